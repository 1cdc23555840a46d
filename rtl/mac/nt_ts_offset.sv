module nt_ts_offset
  import nt_pkg::*;
(
    input  logic             clk,
    input  ptp_time_t        now,
    input  logic      [31:0] offset,
    output ptp_time_t        stamp_time
);

  localparam int SUM_W = 35;
  localparam logic signed [SUM_W-1:0] NS_PER_SEC = SUM_W'(1_000_000_000);
  localparam int MAX_CARRY = 3;

  logic        [     47:0] seconds;
  logic signed [SUM_W-1:0] ns_sum;
  logic signed [      2:0] carry;

  // A 32-bit signed offset moves the time by at most three seconds either way.
  always_ff @(posedge clk) begin
    seconds <= now.sec;
    ns_sum  <= signed'(SUM_W'(now.ns)) + SUM_W'(signed'(offset));
  end

  always_comb begin
    carry = -3'sd3;
    for (int step = -MAX_CARRY + 1; step <= MAX_CARRY; step++) begin
      if (ns_sum >= SUM_W'(step) * NS_PER_SEC) begin
        carry = 3'(step);
      end
    end
  end

  always_ff @(posedge clk) begin
    stamp_time.ns  <= 32'(ns_sum - SUM_W'(carry) * NS_PER_SEC);
    stamp_time.sec <= seconds + 48'(carry);
  end

endmodule
