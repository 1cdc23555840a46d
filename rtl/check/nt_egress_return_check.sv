module nt_egress_return_check #(
    parameter int NUM_BANKS = 4,
    parameter int SEQ_W = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 load,
    input logic                 load_discard,
    input logic                 discarding,
    input logic                 withdrawing,
    input logic                 spec,
    input logic                 drop,
    input logic                 new_frame,
    input logic                 return_valid,
    input logic [          1:0] return_frames,
    input logic                 frame_done,
    input logic                 head_on_wire,
    input logic [          1:0] frame_count,
    input logic                 read_discard,
    input logic                 read_counts,
    input logic                 read_is_head,
    input logic [NUM_BANKS-1:0] grant,
    input logic [NUM_BANKS-1:0] in_flight_stale,
    input logic [NUM_BANKS-1:0] rsp_arrive,
    input logic [          1:0] defer_push,
    input logic [    SEQ_W-1:0] released,
    input logic                 mac_start,
    input logic                 credit_held,
    input logic                 finish_credit,
    input logic                 start_credit
);

  // only a frame that has not started goes back, and it takes every frame of the reader with it
  withdraw_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      withdrawing |-> frame_count != 2'd0 && !head_on_wire && !mac_start && released == '0)
  else $error("a frame handed back after its start");

  // A discard is taken only while every frame the reader holds is on the wire, which the class
  // queue proof assumes. At a link fault a frame that has not started goes back, so the discards
  // can reach it.
  discard_behind_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && load_discard |-> frame_count == 2'd0 || (frame_count == 2'd1 && head_on_wire))
  else $error("discard taken while the reader holds a frame that has not started");

  fault_hands_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      discarding && frame_count != 2'd0 && !head_on_wire
      |-> ##[0:3] (withdrawing || head_on_wire || !discarding))
  else $error("frame that has not started kept through a link fault");

  // A frame read ahead sits behind the head frame, was never taken from its queue and never goes
  // back to it. A pick that takes a frame from the queue behind a head that has not started
  // only confirms the frame read ahead or replaces it.
  spec_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spec |-> frame_count == 2'd2)
  else $error("frame read ahead outside the place behind the head");

  spec_never_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      withdrawing && spec |=> return_valid && return_frames == 2'b01)
  else $error("frame read ahead handed back to its queue");

  spec_replaced :
  assert property (@(posedge clk) disable iff (!rst_n) spec && new_frame |-> drop)
  else $error("third frame taken behind a frame read ahead");

  spec_dropped_at_head_end :
  assert property (@(posedge clk) disable iff (!rst_n) spec && frame_done |-> drop)
  else $error("frame read ahead became the head frame");

  no_load_while_returning :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !withdrawing && !return_valid)
  else $error("frame handed to a reader whose frames are going back");

  // no cell is counted or freed for a frame before its start
  count_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant != '0 && read_counts |-> read_discard || (read_is_head && head_on_wire))
  else $error("read counted before its frame started");

  release_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) defer_push != '0 |-> head_on_wire)
  else $error("cell of a frame not on the wire released to its count");

  two_releases_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) released <= SEQ_W'(2))
  else $error("%0d ring cells released in one cycle", released);

  // reads of frames handed back were stale from the withdrawal on, and nothing else is
  stale_only_after_withdrawal :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      |in_flight_stale
  ) |-> $past(
      withdrawing || drop
  ))
  else $error("read marked stale without a withdrawal");

  stale_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight_stale != '0 |-> ##[0:3] (in_flight_stale & ~rsp_arrive) == '0)
  else $error("stale read not answered");

  // a credit waits at most one cycle
  credit_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(credit_held && finish_credit && start_credit))
  else $error("three credits in one cycle");

endmodule
