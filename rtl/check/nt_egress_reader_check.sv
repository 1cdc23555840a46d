module nt_egress_reader_check
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_BANKS-1:0] grant,
    input logic [NUM_BANKS-1:0] in_flight,
    input logic [NUM_BANKS-1:0] rsp_hit,
    input logic                 load,
    input logic                 read_active,
    input logic                 reads_left,
    input logic [          1:0] frame_count,
    input logic                 frame_done
);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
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
