module nt_classify_arb_check
  import nt_pkg::*;
#(
    parameter int NUM_CHANNELS = 17
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_CHANNELS-1:0]                valid,
    input logic [NUM_CHANNELS-1:0]                pick,
    input logic [NUM_CHANNELS-1:0][ARRIVAL_W-1:0] arrival,
    input logic [   ARRIVAL_W-1:0]                cycle_count
);

  localparam int WAIT_BOUND = 32;

  one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick))
  else $error("more than one request picked");

  pick_was_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (pick & ~valid) == '0)
  else $error("picked channel without a request");

  never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) |valid |-> |pick)
  else $error("requests waiting and none picked");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_wait
    wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[channel] |-> cycle_count - arrival[channel] <= ARRIVAL_W'(WAIT_BOUND))
    else $error("channel %0d request waited over %0d cycles", channel, WAIT_BOUND);
  end

endmodule
