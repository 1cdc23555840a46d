module nt_sched_wait_check
  import nt_pkg::*;
#(
    parameter bit ENABLE = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tx_enable,
    input logic                   link_fault,
    input logic                   preempt_active,
    input logic [            1:0] add_frag_size,
    input logic                   gate_hold,
    input logic                   gate_enable,
    input logic                   load,
    input logic                   load_discard,
    input logic [NUM_CLASSES-1:0] held,
    input logic                   start_valid,
    input logic                   return_valid
);

  // cycles from a change of the port's state to the last pick that used the state before it
  localparam int STATE_LAG = 3;

  logic                           watching;
  logic                           excused;
  logic                           active_seen;
  logic [                    1:0] frag_seen;
  logic                           hold_seen;
  logic                           enable_seen;
  logic [$clog2(STATE_LAG+1)-1:0] since_change;
  logic                           disturbed;

  // The exceptions of the rule: a change of the port's preemption state or a release of its hold
  // around the pick, a write that sets GATE_ENABLE, a link fault and a transmit disable.
  assign disturbed = link_fault || !tx_enable || since_change != '0
      || preempt_active != active_seen || add_frag_size != frag_seen
      || (hold_seen && !gate_hold) || (gate_enable && !enable_seen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_seen <= 1'b0;
      frag_seen <= '0;
      hold_seen <= 1'b0;
      enable_seen <= 1'b0;
      since_change <= '0;
    end else begin
      active_seen <= preempt_active;
      frag_seen   <= add_frag_size;
      hold_seen   <= gate_hold;
      enable_seen <= gate_enable;
      if (preempt_active != active_seen || add_frag_size != frag_seen) begin
        since_change <= ($clog2(STATE_LAG + 1))'(STATE_LAG);
      end else if (since_change != '0) begin
        since_change <= since_change - 1'b1;
      end
    end
  end

  // an express frame loaded while its reader held no frame, until it starts or goes back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      excused  <= 1'b0;
    end else if (load && !load_discard && held == '0) begin
      watching <= 1'b1;
      excused  <= disturbed;
    end else if (start_valid || return_valid) begin
      watching <= 1'b0;
      excused  <= 1'b0;
    end else if (watching && disturbed) begin
      excused <= 1'b1;
    end
  end

  // the host has no gates and no preemptable MAC
  if (ENABLE) begin : g_check
    express_pick_not_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        watching && !excused && !disturbed |-> !return_valid);
  end else begin : g_host
    logic unused_watch;

    assign unused_watch = ^{watching, excused, disturbed, return_valid};
  end

endmodule
