module nt_egress_reader_check
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int SEQ_W = 8,
    parameter int NEXT_CELL_W = 8,
    parameter int KEY_W = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [  NUM_BANKS-1:0]            grant,
    input logic [  NUM_BANKS-1:0]            in_flight,
    input logic [  NUM_BANKS-1:0]            rsp_hit,
    input logic                              load,
    input logic                              read_active,
    input logic                              reads_left,
    input logic [            1:0]            frame_count,
    input logic                              frame_done,
    input logic [      SEQ_W-1:0]            read_base,
    input logic [      SEQ_W-1:0]            oldest,
    input logic [NEXT_CELL_W-1:0]            next_cell    [NUM_BANKS],
    input logic [      SEQ_W-1:0]            read_distance[NUM_BANKS],
    input logic [  NUM_BANKS-1:0][KEY_W-1:0] req_key,
    input logic                              in_frame,
    input logic [      SEQ_W-1:0]            head_base
);

  // a grant 4 cycles ahead of a cell's first word lands it in time
  localparam int MIN_WORDS_AHEAD = 4;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [SEQ_W-1:0] distance;

    assign distance = read_base + next_cell[b] - oldest;

    distance_kept :
    assert property (@(posedge clk) disable iff (!rst_n) read_active |-> read_distance[b] == distance)
    else $error("bank %0d distance register differs from its cell", b);

    // the bank wait bound: an urgent read of the frame on the wire is never granted late
    urgent_read_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[b] && req_key[b][KEY_W-1:KEY_W-2] == 2'b01 && in_frame && read_base == head_base
        |-> req_key[b][KEY_W-3:1] >= (KEY_W - 3)'(MIN_WORDS_AHEAD))
    else $error("bank %0d urgent read granted %0d words ahead", b, req_key[b][KEY_W-3:1]);

    one_read_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) grant[b] |-> !in_flight[b])
    else $error("second read in flight on bank %0d", b);

    response_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_hit[b] |-> in_flight[b])
    else $error("response on bank %0d with no read in flight", b);
  end

  // the earlier frame's last responses may land in the load cycle, never later
  load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> !(read_active && reads_left) && (in_flight & ~rsp_hit) == '0)
  else $error("frame handed to a busy reader");

  frame_list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) frame_count <= 2'd2);

  done_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> frame_count != '0);

endmodule
