module nt_time_base
  import nt_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
           nt_time_ctl_if.server ctl,
           nt_time_if.source     time_out,
    output time_view_t           time_next
);

  localparam int SUM_W = 35;
  localparam logic signed [SUM_W-1:0] NS_PER_SEC = SUM_W'(1_000_000_000);
  localparam logic [7:0] RESET_INC_NS = TIME_INC_RESET_UNITS[39:32];
  localparam logic [31:0] RESET_INC_FRAC = TIME_INC_RESET_UNITS[31:0];
  localparam int ELAPSED_UNITS_W = 64;
  localparam int ELAPSED_W = $bits(elapsed_t);
  localparam int ELAPSED_DROP_W = ELAPSED_UNITS_W - ELAPSED_W;

  logic        [               47:0] seconds;
  logic        [               31:0] nanoseconds;
  logic        [                7:0] inc_ns;
  logic        [               31:0] frac_ahead;
  logic                              frac_carry;
  logic        [               32:0] frac_sum;

  logic signed [          SUM_W-1:0] adjust_term;
  logic signed [          SUM_W-1:0] ns_sum;
  logic signed [          SUM_W-1:0] ns_minus_one;
  logic signed [          SUM_W-1:0] ns_minus_two;
  logic        [               31:0] ns_plus_one;
  logic        [               47:0] next_seconds;
  logic        [               31:0] next_nanoseconds;
  logic signed [          SUM_W-1:0] set_sum;
  logic signed [          SUM_W-1:0] set_over;
  ptp_time_t                         set_time;
  ptp_time_t                         next_time;

  logic        [ELAPSED_UNITS_W-1:0] elapsed_units;
  elapsed_t    [   ELAPSED_LEAD-1:0] elapsed_delay;

  // The fraction runs one step ahead, so the carry into the nanoseconds of the step from cycle c
  // to c + 1 is a register at the start of cycle c. The increment is registered for the same
  // reason and takes effect one cycle after ctl shows it.
  assign frac_sum = {1'b0, frac_ahead} + {1'b0, ctl.inc_frac};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_ns <= RESET_INC_NS;
      frac_ahead <= RESET_INC_FRAC;
      frac_carry <= 1'b0;
    end else begin
      inc_ns <= ctl.inc_ns;
      if (ctl.set) begin
        frac_ahead <= ctl.inc_frac;
        frac_carry <= 1'b0;
      end else begin
        frac_ahead <= frac_sum[31:0];
        frac_carry <= frac_sum[32];
      end
    end
  end

  // nanoseconds, all wrap candidates in parallel
  assign adjust_term = ctl.adjust ? SUM_W'(signed'(ctl.adjust_ns)) : '0;
  assign ns_sum = signed'(SUM_W'(nanoseconds)) + signed'(SUM_W'(inc_ns)) + adjust_term
      + signed'(SUM_W'(frac_carry));
  assign ns_minus_one = ns_sum - NS_PER_SEC;
  assign ns_minus_two = ns_sum - 2 * NS_PER_SEC;
  assign ns_plus_one = 32'(ns_sum + NS_PER_SEC);

  // seconds, carry select
  always_comb begin
    if (!ns_minus_two[SUM_W-1]) begin
      next_nanoseconds = ns_minus_two[31:0];
      next_seconds = seconds + 48'd2;
    end else if (!ns_minus_one[SUM_W-1]) begin
      next_nanoseconds = ns_minus_one[31:0];
      next_seconds = seconds + 48'd1;
    end else if (ns_sum[SUM_W-1]) begin
      next_nanoseconds = ns_plus_one;
      next_seconds = seconds - 48'd1;
    end else begin
      next_nanoseconds = ns_sum[31:0];
      next_seconds = seconds;
    end
  end

  // a set with an adjustment in the same command loads the set value moved by the adjustment
  assign set_sum  = signed'(SUM_W'(ctl.set_value.ns)) + adjust_term;
  assign set_over = set_sum - NS_PER_SEC;

  always_comb begin
    if (!set_over[SUM_W-1]) begin
      set_time = '{sec: ctl.set_value.sec + 48'd1, ns: set_over[31:0]};
    end else if (set_sum[SUM_W-1]) begin
      set_time = '{sec: ctl.set_value.sec - 48'd1, ns: 32'(set_sum + NS_PER_SEC)};
    end else begin
      set_time = '{sec: ctl.set_value.sec, ns: set_sum[31:0]};
    end
  end

  assign next_time = ctl.set ? set_time : '{sec: next_seconds, ns: next_nanoseconds};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seconds <= '0;
      nanoseconds <= '0;
    end else begin
      seconds <= next_time.sec;
      nanoseconds <= next_time.ns;
    end
  end

  assign ctl.now.sec = seconds;
  assign ctl.now.ns  = nanoseconds;

  // elapsed count, one cycle ahead of elapsed_ahead and then delayed to elapsed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elapsed_units <= ELAPSED_UNITS_W'(TIME_INC_RESET_UNITS) * ELAPSED_UNITS_W'(ELAPSED_LEAD + 1);
      for (int stage = 0; stage < ELAPSED_LEAD; stage++) begin
        elapsed_delay[stage] <= elapsed_t'((ELAPSED_UNITS_W'(TIME_INC_RESET_UNITS)
            * ELAPSED_UNITS_W'(ELAPSED_LEAD - stage)) >> ELAPSED_DROP_W);
      end
    end else begin
      elapsed_units <= elapsed_units + ELAPSED_UNITS_W'({ctl.inc_ns, ctl.inc_frac});
      elapsed_delay <= {
        elapsed_delay[ELAPSED_LEAD-2:0], elapsed_units[ELAPSED_UNITS_W-1-:ELAPSED_W]
      };
    end
  end

  // values of the next cycle, registered by every consumer's copy
  assign time_next.now = next_time;
  assign time_next.jump = ctl.set || ctl.adjust;
  assign time_next.step_ns = {1'b0, ctl.inc_ns} + {8'd0, frac_sum[32] && !ctl.set};
  assign time_next.elapsed = elapsed_delay[ELAPSED_LEAD-1];
  assign time_next.elapsed_ahead = elapsed_units[ELAPSED_UNITS_W-1-:ELAPSED_W];

  nt_time_copy u_copy (
      .clk      (clk),
      .rst_n    (rst_n),
      .time_next(time_next),
      .time_out (time_out)
  );

endmodule
