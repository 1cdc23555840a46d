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
  // a 32-bit signed offset moves the time by at most three seconds either way
  localparam int MAX_CARRY = 3;
  localparam int CARRIES = 2 * MAX_CARRY + 1;

  logic        [       47:0] seconds;
  logic signed [  SUM_W-1:0] ns_sum;
  logic signed [  SUM_W-1:0] ns_candidate [CARRIES];
  logic        [       47:0] sec_candidate[CARRIES];
  logic        [CARRIES-1:0] in_range;
  ptp_time_t                 normalized;

  always_ff @(posedge clk) begin
    seconds <= now.sec;
    ns_sum  <= signed'(SUM_W'(now.ns)) + SUM_W'(signed'(offset));
  end

  // Every carry is tried in parallel, and the largest whose remainder is not negative wins.
  always_comb begin
    for (int index = 0; index < CARRIES; index++) begin
      ns_candidate[index] = ns_sum - SUM_W'(index - MAX_CARRY) * NS_PER_SEC;
      sec_candidate[index] = seconds + 48'(index - MAX_CARRY);
      in_range[index] = !ns_candidate[index][SUM_W-1];
    end
  end

  always_comb begin
    normalized = '{sec: sec_candidate[0], ns: ns_candidate[0][31:0]};
    for (int index = 1; index < CARRIES; index++) begin
      if (in_range[index]) begin
        normalized = '{sec: sec_candidate[index], ns: ns_candidate[index][31:0]};
      end
    end
  end

  always_ff @(posedge clk) begin
    stamp_time <= normalized;
  end

endmodule
