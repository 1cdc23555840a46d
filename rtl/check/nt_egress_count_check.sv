module nt_egress_count_check #(
    parameter int READ_COUNT_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    read_valid,
    input logic                    clear_done,
    input logic                    update_valid,
    input logic [READ_COUNT_W-1:0] count_after,
    input logic [             3:0] stage1_copies,
    input logic [READ_COUNT_W-1:0] stage1_served
);

  no_read_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> clear_done)
  else $error("bank read before the read counts were cleared");

  // a count that passed copies would free a cell twice or never
  count_within_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> count_after <= stage1_copies && stage1_served != '0)
  else $error("read count %0d past %0d copies", count_after, stage1_copies);

  clear_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) clear_done |=> clear_done);

endmodule
