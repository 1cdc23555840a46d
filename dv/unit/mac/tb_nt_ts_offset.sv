module tb_nt_ts_offset;
  import nt_pkg::*;

  localparam longint NS_PER_SEC = 1_000_000_000;
  localparam int CASES = 20000;
  localparam int WATCHDOG_CYCLES = CASES + 100;

  logic             clk;
  ptp_time_t        now;
  logic      [31:0] offset;
  ptp_time_t        stamp_time;
  elapsed_t         elapsed;
  elapsed_t         stamp_elapsed;

  nt_ts_offset dut (
      .clk       (clk),
      .now       (now),
      .offset    (offset),
      .stamp_time(stamp_time)
  );

  nt_elapsed_offset elapsed_dut (
      .clk          (clk),
      .elapsed      (elapsed),
      .offset       (offset),
      .stamp_elapsed(stamp_elapsed)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic ptp_time_t expected(input ptp_time_t base, input logic [31:0] add);
    longint total;
    ptp_time_t value;
    total = longint'(base.sec) * NS_PER_SEC + longint'(base.ns) + longint'(signed'(add));
    value.sec = 48'(total / NS_PER_SEC);
    value.ns = 32'(total % NS_PER_SEC);
    return value;
  endfunction

  // sums on both sides of every seconds boundary the offset can reach
  function automatic void pick(output ptp_time_t base, output logic [31:0] add);
    longint target;
    longint ns;
    int kind = $urandom_range(3);
    base.sec = 48'd1000 + 48'($urandom_range(1000));
    ns = longint'($urandom_range(999_999_999));
    if (kind == 0) begin
      add = $urandom();
    end else begin
      target = longint'($urandom_range(5)) - 2;
      target = target * NS_PER_SEC + longint'($urandom_range(2)) - 1;
      if (kind == 3) begin
        target = target - longint'(target % NS_PER_SEC);
      end
      add = 32'(target - ns);
      if (target - ns > 64'sd2147483647 || target - ns < -64'sd2147483648) begin
        add = 32'(target % NS_PER_SEC - ns);
      end
    end
    base.ns = 32'(ns);
  endfunction

  // elapsed counts near the wrap and offsets near both ends of the signed range
  function automatic elapsed_t pick_elapsed(input logic [31:0] add);
    elapsed_t value;
    value.frac = 16'($urandom());
    unique case ($urandom_range(
        3
    ))
      0: value.ns = $urandom();
      1: value.ns = 32'($urandom_range(2000));
      2: value.ns = 32'hFFFF_FFFF - 32'($urandom_range(2000));
      default: value.ns = 32'h8000_0000 - add + 32'($urandom_range(4)) - 32'd2;
    endcase
    return value;
  endfunction

  function automatic logic [31:0] edge_offset();
    unique case ($urandom_range(
        3
    ))
      0: return 32'h7FFF_FFFF - 32'($urandom_range(1000));
      1: return 32'h8000_0000 + 32'($urandom_range(1000));
      2: return 32'($urandom_range(1000)) - 32'd500;
      default: return $urandom();
    endcase
  endfunction

  ptp_time_t want_q[$];
  elapsed_t elapsed_want_q[$];
  int elapsed_errors = 0;
  int elapsed_wraps = 0;

  initial begin
    ptp_time_t base;
    logic [31:0] add;
    now = '0;
    offset = '0;
    for (int i = 0; i < CASES + 2; i++) begin
      @(negedge clk);
      if (i >= 2) begin
        if (stamp_time != want_q[0]) begin
          errors++;
          if (errors <= 20) begin
            $display("ERROR case %0d: stamp %0d s %0d ns, expected %0d s %0d ns", i - 2,
                     stamp_time.sec, stamp_time.ns, want_q[0].sec, want_q[0].ns);
          end
        end
        void'(want_q.pop_front());
        if (stamp_elapsed !== elapsed_want_q[0]) begin
          elapsed_errors++;
          if (elapsed_errors <= 20) begin
            $display("ERROR case %0d: elapsed stamp %h, expected %h", i - 2, stamp_elapsed,
                     elapsed_want_q[0]);
          end
        end
        void'(elapsed_want_q.pop_front());
      end
      pick(base, add);
      if (i % 2 == 1) begin
        add = edge_offset();
      end
      now = base;
      offset = add;
      elapsed = pick_elapsed(add);
      want_q.push_back(expected(base, add));
      elapsed_want_q.push_back('{ns: 32'(64'(elapsed.ns) + 64'(add)), frac: elapsed.frac});
      if (longint'(elapsed.ns) + longint'(signed'(add)) > 64'sh0_FFFF_FFFF ||
          longint'(elapsed.ns) + longint'(signed'(add)) < 0) begin
        elapsed_wraps++;
      end
    end
    if (errors != 0 || elapsed_errors != 0) begin
      $fatal(1, "FAIL: %0d of %0d stamps and %0d elapsed stamps wrong", errors, CASES,
             elapsed_errors);
    end
    if (elapsed_wraps < CASES / 10) begin
      $fatal(1, "FAIL: only %0d elapsed stamps wrapped", elapsed_wraps);
    end
    $display("tb_nt_ts_offset: %0d stamps and elapsed stamps checked (%0d wrapped), passed", CASES,
             elapsed_wraps);
    $finish;
  end

endmodule
