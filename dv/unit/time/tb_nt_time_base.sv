module tb_nt_time_base;
  import nt_pkg::*;

  localparam int NUM_CYCLES = 400_000;
  localparam int WATCHDOG_CYCLES = NUM_CYCLES + 1000;
  localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;
  localparam logic [7:0] RESET_INC_NS = 8'd2;
  localparam logic [31:0] RESET_INC_FRAC = 32'h8F5C_28F6;

  typedef logic [127:0] wide_t;

  logic clk;
  logic rst_n;

  nt_time_ctl_if ctl ();
  nt_time_if time_now ();
  time_view_t time_next;
  time_view_t last_next;

  nt_time_bind binds ();

  nt_time_base dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl      (ctl.server),
      .time_out (time_now.source),
      .time_next(time_next)
  );

  // exact model: time in units of 2^-32 ns, seconds modulo 2^48
  wide_t              model_time;
  logic        [ 7:0] model_inc_ns;
  logic        [31:0] model_inc_frac;
  int unsigned        cycle;
  int unsigned        errors;
  int unsigned        checks;
  int unsigned        carries;
  int unsigned        borrows;
  logic        [47:0] last_seconds;
  ptp_time_t          trim_start;
  ptp_time_t          trim_end;

  // elapsed count model: A of this cycle, E of this cycle, and the increments E still has to take
  logic        [63:0] model_ahead;
  logic        [63:0] model_elapsed;
  logic        [39:0] model_inc_delay [ELAPSED_LEAD];
  logic               model_jump;
  elapsed_t           ahead_history   [ELAPSED_LEAD];
  int unsigned        elapsed_checks;
  int unsigned        lead_checks;
  int unsigned        step_checks;
  ptp_time_t          sync_in_time;
  elapsed_t           sync_in_elapsed;

  localparam int TRIM_START_CYCLE = 210_000;
  // a frame waits 782 cycles (2,000 ns) from cycle SYNC_IN, and the time is adjusted by -500 ns
  // while it waits
  localparam int SYNC_SET_CYCLE = 4000;
  localparam int SYNC_IN_CYCLE = SYNC_SET_CYCLE + 2;
  localparam int SYNC_ADJUST_CYCLE = SYNC_IN_CYCLE + 400;
  localparam int SYNC_OUT_CYCLE = SYNC_IN_CYCLE + 782;
  localparam logic [39:0] RESET_INC_UNITS = {RESET_INC_NS, RESET_INC_FRAC};
  localparam int TRIM_CYCLES = NUM_CYCLES - 1 - TRIM_START_CYCLE;

  localparam wide_t SEC_UNITS = wide_t'(NS_PER_SEC) << 32;
  localparam wide_t WRAP_UNITS = SEC_UNITS << 48;

  function automatic ptp_time_t model_now(input wide_t time_units);
    wide_t ns_total;
    ptp_time_t value;
    ns_total  = time_units >> 32;
    value.sec = 48'(ns_total / wide_t'(NS_PER_SEC));
    value.ns  = 32'(ns_total % wide_t'(NS_PER_SEC));
    return value;
  endfunction

  function automatic wide_t units_of(input ptp_time_t value);
    return ((wide_t'(value.sec) * wide_t'(NS_PER_SEC)) + wide_t'(value.ns)) << 32;
  endfunction

  function automatic wide_t wrap_add(input wide_t base, input longint delta_units);
    wide_t sum;
    wide_t magnitude;
    if (delta_units >= 0) begin
      magnitude = wide_t'(64'(delta_units));
      sum = base + magnitude;
      if (sum >= WRAP_UNITS) sum -= WRAP_UNITS;
    end else begin
      magnitude = wide_t'(64'(-delta_units));
      if (base >= magnitude) sum = base - magnitude;
      else sum = base + WRAP_UNITS - magnitude;
    end
    return sum;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus
  task automatic idle_ctl();
    ctl.set = 1'b0;
    ctl.adjust = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    ctl.inc_ns = RESET_INC_NS;
    ctl.inc_frac = RESET_INC_FRAC;
    ctl.set = 1'b0;
    ctl.adjust = 1'b0;
    ctl.set_value = '0;
    ctl.adjust_ns = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  end

  // one control action a cycle, drawn at random in phases
  always @(posedge clk) begin
    if (rst_n) begin
      ctl.set <= 1'b0;
      ctl.adjust <= 1'b0;
      if (cycle == 1000) begin
        // a set just below the rollover
        ctl.set <= 1'b1;
        ctl.set_value <= '{sec: 48'd5, ns: 32'd999_999_990};
      end else if (cycle == 2000) begin
        ctl.set <= 1'b1;
        ctl.set_value <= '{sec: 48'hFFFF_FFFF_FFFF, ns: 32'd999_999_999};
      end else if (cycle == 3000) begin
        ctl.set <= 1'b1;
        ctl.set_value <= '{sec: 48'd100, ns: 32'd3};
      end else if (cycle == 3001) begin
        // borrow from the seconds
        ctl.adjust <= 1'b1;
        ctl.adjust_ns <= -32'sd10;
      end else if (cycle == 3002) begin
        ctl.adjust <= 1'b1;
        ctl.adjust_ns <= 32'sd999_999_999;
      end else if (cycle == 3003) begin
        ctl.adjust <= 1'b1;
        ctl.adjust_ns <= 32'sd999_999_999;
      end else if (cycle == 3004) begin
        ctl.adjust <= 1'b1;
        ctl.adjust_ns <= -32'sd999_999_999;
      end else if (cycle == 3005) begin
        // a set and an adjustment in one command, across the second both ways
        ctl.set <= 1'b1;
        ctl.set_value <= '{sec: 48'd200, ns: 32'd999_999_000};
        ctl.adjust <= 1'b1;
        ctl.adjust_ns <= 32'sd2_000;
      end else if (cycle == 3006) begin
        ctl.set <= 1'b1;
        ctl.set_value <= '{sec: 48'd300, ns: 32'd1_000};
        ctl.adjust <= 1'b1;
        ctl.adjust_ns <= -32'sd2_000;
      end else if (cycle == SYNC_SET_CYCLE) begin
        ctl.set <= 1'b1;
        ctl.set_value <= '{sec: 48'd0, ns: 32'd1_000_000};
      end else if (cycle == SYNC_ADJUST_CYCLE) begin
        ctl.adjust <= 1'b1;
        ctl.adjust_ns <= -32'sd500;
      end else if (cycle > 5000 && cycle < 200_000) begin
        unique case ($urandom_range(
            0, 99
        ))
          0: begin
            ctl.set <= 1'b1;
            ctl.set_value.sec <= {16'($urandom_range(0, 65535)), $urandom};
            ctl.set_value.ns <= $urandom_range(0, 999_999_999);
          end
          1, 2: begin
            ctl.adjust <= 1'b1;
            ctl.adjust_ns <= 32'($urandom_range(0, 1_999_999_998)) - 32'd999_999_999;
          end
          3: begin
            ctl.adjust <= 1'b1;
            ctl.adjust_ns <= 32'($urandom_range(0, 200)) - 32'd100;
          end
          4: begin
            ctl.inc_ns   <= 8'($urandom_range(0, 255));
            ctl.inc_frac <= $urandom;
          end
          6: begin
            ctl.set <= 1'b1;
            ctl.set_value.sec <= {16'($urandom_range(0, 65535)), $urandom};
            ctl.set_value.ns <= $urandom_range(0, 999_999_999);
            ctl.adjust <= 1'b1;
            ctl.adjust_ns <= 32'($urandom_range(0, 1_999_999_998)) - 32'd999_999_999;
          end
          5: begin
            ctl.inc_ns   <= RESET_INC_NS;
            ctl.inc_frac <= RESET_INC_FRAC + 32'($urandom_range(0, 2000)) - 32'd1000;
          end
          default: ;
        endcase
      end else if (cycle == 200_000) begin
        // long run at the nominal rate with a trimmed fraction
        ctl.inc_ns   <= RESET_INC_NS;
        ctl.inc_frac <= RESET_INC_FRAC;
      end
    end
  end

  // model and check
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      model_time <= '0;
      model_inc_ns <= RESET_INC_NS;
      model_inc_frac <= RESET_INC_FRAC;
      model_ahead <= 64'(RESET_INC_UNITS) * ELAPSED_LEAD;
      model_elapsed <= '0;
      model_jump <= 1'b0;
      for (int stage = 0; stage < ELAPSED_LEAD; stage++) begin
        model_inc_delay[stage] <= RESET_INC_UNITS;
      end
    end else begin
      ptp_time_t expected;
      expected = model_now(model_time);
      checks <= checks + 1;
      if (time_now.now !== expected || dut.ctl.now !== expected) begin
        errors <= errors + 1;
        if (errors < 10) begin
          $error("cycle %0d: time %0d.%09d, expected %0d.%09d", cycle, time_now.now.sec,
                 time_now.now.ns, expected.sec, expected.ns);
        end
      end

      // elapsed count and its lead, the step and the jump flag
      if (time_now.elapsed !== model_elapsed[63:16] || time_now.elapsed_ahead !== model_ahead[63:16])
      begin
        errors <= errors + 1;
        if (errors < 10) begin
          $error("cycle %0d: elapsed %h ahead %h, expected %h ahead %h", cycle, time_now.elapsed,
                 time_now.elapsed_ahead, model_elapsed[63:16], model_ahead[63:16]);
        end
      end
      elapsed_checks <= elapsed_checks + 1;
      if (cycle >= ELAPSED_LEAD) begin
        if (time_now.elapsed !== ahead_history[ELAPSED_LEAD-1]) begin
          errors <= errors + 1;
          $error("cycle %0d: elapsed %h differs from elapsed_ahead four cycles earlier %h", cycle,
                 time_now.elapsed, ahead_history[ELAPSED_LEAD-1]);
        end
        lead_checks <= lead_checks + 1;
      end
      for (int stage = ELAPSED_LEAD - 1; stage > 0; stage--) begin
        ahead_history[stage] <= ahead_history[stage-1];
      end
      ahead_history[0] <= time_now.elapsed_ahead;
      begin
        logic [32:0] frac_sum;
        frac_sum = {1'b0, model_time[31:0]} + {1'b0, model_inc_frac};
        if (time_now.step_ns !== {1'b0, model_inc_ns} + 9'(frac_sum[32]) ||
            time_now.jump !== model_jump) begin
          errors <= errors + 1;
          if (errors < 10) begin
            $error("cycle %0d: step %0d jump %b, expected step %0d jump %b", cycle,
                   time_now.step_ns, time_now.jump, {1'b0, model_inc_ns} + 9'(frac_sum[32]),
                   model_jump);
          end
        end
        step_checks <= step_checks + 1;
      end

      // every copy shows the values the time base gave for its cycle
      if (cycle > 0 && {time_now.now, time_now.jump, time_now.step_ns, time_now.elapsed,
                        time_now.elapsed_ahead} !== last_next) begin
        errors <= errors + 1;
        $error("cycle %0d: copy differs from the time base's values for the cycle", cycle);
      end
      last_next <= time_next;

      // a frame held across an adjustment keeps its elapsed residence
      if (cycle == SYNC_IN_CYCLE) begin
        sync_in_time <= time_now.now;
        sync_in_elapsed <= time_now.elapsed;
      end
      if (cycle == SYNC_OUT_CYCLE) begin
        longint time_gap;
        longint elapsed_gap;
        time_gap = longint'(time_now.now.ns) - longint'(sync_in_time.ns);
        elapsed_gap = longint'(32'(time_now.elapsed.ns - sync_in_elapsed.ns));
        $display("held frame: time from %0d ns to %0d ns (%0d ns), elapsed %0d ns",
                 sync_in_time.ns, time_now.now.ns, time_gap, elapsed_gap);
        if (sync_in_time.ns != 32'd1_000_000 || elapsed_gap < 2000 || elapsed_gap > 2003 ||
            time_gap - elapsed_gap < -501 || time_gap - elapsed_gap > -499) begin
          errors <= errors + 1;
          $error("held frame: elapsed residence %0d ns, time difference %0d ns", elapsed_gap,
                 time_gap);
        end
      end

      if (time_now.now.sec == last_seconds + 48'd1) carries <= carries + 1;
      if (time_now.now.sec == last_seconds - 48'd1) borrows <= borrows + 1;
      last_seconds <= time_now.now.sec;
      if (cycle == TRIM_START_CYCLE) trim_start <= time_now.now;
      if (cycle == NUM_CYCLES - 1) trim_end <= time_now.now;

      // the increment in ctl is used from the next step on
      model_inc_ns   <= ctl.inc_ns;
      model_inc_frac <= ctl.inc_frac;
      model_jump     <= ctl.set || ctl.adjust;

      // the elapsed count takes every step's increment, set or not, and E four cycles after A
      model_ahead    <= model_ahead + 64'({model_inc_ns, model_inc_frac});
      model_elapsed  <= model_elapsed + 64'(model_inc_delay[ELAPSED_LEAD-1]);
      for (int stage = ELAPSED_LEAD - 1; stage > 0; stage--) begin
        model_inc_delay[stage] <= model_inc_delay[stage-1];
      end
      model_inc_delay[0] <= {model_inc_ns, model_inc_frac};
      if (ctl.set) begin
        wide_t loaded;
        loaded = units_of(ctl.set_value);
        if (ctl.adjust) begin
          loaded = wrap_add(loaded, longint'(signed'(ctl.adjust_ns)) <<< 32);
        end
        model_time <= loaded;
      end else begin
        wide_t stepped;
        stepped = wrap_add(model_time, longint'({model_inc_ns, model_inc_frac}));
        if (ctl.adjust) begin
          stepped = wrap_add(stepped, longint'(signed'(ctl.adjust_ns)) <<< 32);
        end
        model_time <= stepped;
      end
      cycle <= cycle + 1;
    end
  end

  // watchdog and result
  initial begin
    errors = 0;
    checks = 0;
    carries = 0;
    borrows = 0;
    elapsed_checks = 0;
    lead_checks = 0;
    step_checks = 0;
    last_seconds = '0;
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: time base test did not finish");
  end

  initial begin
    wait (rst_n === 1'b1);
    wait (cycle == NUM_CYCLES);
    @(posedge clk);
    begin
      longint elapsed_ns;
      longint nominal_ns;
      elapsed_ns = (longint'(trim_end.sec) - longint'(trim_start.sec)) * 1_000_000_000
          + longint'(trim_end.ns) - longint'(trim_start.ns);
      // 2.56 ns a cycle
      nominal_ns = 64'(TRIM_CYCLES) * 256 / 100;
      $display("rate trim: %0d ns over %0d cycles, nominal %0d ns", elapsed_ns, TRIM_CYCLES,
               nominal_ns);
      if (elapsed_ns < nominal_ns - 1 || elapsed_ns > nominal_ns + 1) begin
        errors = errors + 1;
        $error("rate trim off by more than 1 ns");
      end
    end
    $display("time base: %0d checks, %0d seconds carries, %0d borrows, %0d errors", checks,
             carries, borrows, errors);
    $display("elapsed count: %0d checks against the model, %0d against elapsed_ahead, %0d steps",
             elapsed_checks, lead_checks, step_checks);
    if (errors != 0 || checks < NUM_CYCLES - 1 || carries == 0 || borrows == 0 ||
        elapsed_checks < NUM_CYCLES - 1 || lead_checks < NUM_CYCLES - 1 - ELAPSED_LEAD ||
        step_checks < NUM_CYCLES - 1) begin
      $fatal(1, "time base test failed");
    end
    $display("PASS tb_nt_time_base");
    $finish;
  end

endmodule
