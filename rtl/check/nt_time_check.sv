module nt_time_check
  import nt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input time_view_t view
);

  localparam longint NS_PER_SEC = 1_000_000_000;

  logic      [             2:0] settled;
  ptp_time_t                    last_now;
  logic      [             8:0] last_step;
  elapsed_t  [ELAPSED_LEAD-1:0] ahead_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 3'(ELAPSED_LEAD)) begin
      settled <= settled + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    last_now <= view.now;
    last_step <= view.step_ns;
    ahead_history <= {ahead_history[ELAPSED_LEAD-2:0], view.elapsed_ahead};
  end

  function automatic ptp_time_t stepped(input ptp_time_t base, input logic [8:0] step);
    longint total;
    ptp_time_t value;
    total = longint'(base.ns) + longint'(step);
    value.sec = total >= NS_PER_SEC ? base.sec + 48'd1 : base.sec;
    value.ns = 32'(total >= NS_PER_SEC ? total - NS_PER_SEC : total);
    return value;
  endfunction

  // between time changes the time moves by exactly the announced step
  time_follows_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled != '0 && !view.jump |-> view.now == stepped(last_now, last_step));

  // the lead count is the count of the cycle ELAPSED_LEAD cycles later
  elapsed_follows_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == 3'(ELAPSED_LEAD) |-> view.elapsed == ahead_history[ELAPSED_LEAD-1]);

endmodule
