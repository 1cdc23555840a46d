module nt_buf_write_check
  import nt_pkg::*;
#(
    parameter int PENDING_DEPTH = 128,
    parameter int FRAME_DEPTH = 8,
    localparam int PEND_PTR_W = $clog2(PENDING_DEPTH),
    localparam int RECORD_W = 1 + FRAME_CELLS_W
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                beat_valid,
    input logic                                beat_sop,
    input logic                                beat_eop,
    input rx_err_e                             beat_err,
    input logic                                in_frame,
    input logic    [                      1:0] want,
    input logic    [                      1:0] take,
    input logic                                nobuf,
    input logic                                spares_ok,
    input logic                                pend_ok,
    input logic                                room_ok,
    input logic    [        FRAME_CELLS_W-1:0] cells_next,
    input logic    [           PEND_PTR_W+1:0] pend_used,
    input logic                                late_valid,
    input logic                                record_push,
    input logic                                record_full,
    input logic                                verdict_valid,
    input logic                                verdict_full,
    input logic    [$clog2(FRAME_DEPTH+1)-1:0] record_count,
    input logic    [$clog2(FRAME_DEPTH+1)-1:0] verdict_count,
    input logic                                decided,
    input logic                                verdict_head,
    input logic    [             RECORD_W-1:0] record_head,
    input logic                                ret_valid,
    input logic                                ret_grant,
    input logic                                return_full,
    input logic                                read_inflight,
    input logic                                read_issue,
    input logic    [           PEND_PTR_W-1:0] pend_read,
    input logic                                pend_store,
    input logic    [           PEND_PTR_W-1:0] pend_store_addr
);

  // frames are well formed
  sop_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_sop |-> !in_frame);

  beat_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_sop |-> in_frame);

  runt_takes_no_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_eop && beat_err == RX_RUNT |-> cells_next == '0);

  frame_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) cells_next <= FRAME_CELLS_W'(64));

  // the line's bank queues never refuse a cell
  cell_fifo_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) want != '0 && !nobuf |-> room_ok);

  // pending list and frame records
  pending_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pend_used) <= PENDING_DEPTH)
  else $error("pending %0d", pend_used);

  late_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) late_valid |-> take != 2'd2);

  record_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> !record_full)
  else
    $error(
        "frame records full: %0d verdicts waiting, %0d cells pending, return %0b",
        verdict_count,
        pend_used,
        ret_valid
    );

  verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> !verdict_full);

  verdict_for_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_count < record_count || (record_push && verdict_count == record_count));

  nobuf_frame_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && verdict_head |-> !record_head[RECORD_W-1]);

  return_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ret_grant |-> ret_valid);

  return_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight |-> !return_full);

  // the pending RAM's write lags a cycle, so no read may meet an entry still on its way
  pending_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && pend_store |-> pend_read != pend_store_addr);

  // coverage of the refusal causes
  cover_no_spare :
  cover property (@(posedge clk) disable iff (!rst_n) want != '0 && !nobuf && !spares_ok);

  cover_pending_full :
  cover property (@(posedge clk) disable iff (!rst_n) want != '0 && !nobuf && !pend_ok);

endmodule
