module nt_egress_count_check
  import nt_pkg::*;
#(
    parameter  int READ_COUNT_W   = 4,
    parameter  int CELLS_PER_BANK = 16384,
    localparam int ADDR_W         = $clog2(CELLS_PER_BANK)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     read_valid,
    input logic                     clear_done,
    input logic                     update_valid,
    input logic  [READ_COUNT_W-1:0] count_after,
    input logic  [             3:0] stage1_copies,
    input logic  [READ_COUNT_W-1:0] stage1_served,
    input cell_t                    read_cell,
    input logic  [             3:0] read_copies,
    input logic  [READ_COUNT_W-1:0] read_served,
    input logic                     free_valid,
    input cell_t                    free_cell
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

  // copies served so far of every cell, summed from the reads
  logic  [READ_COUNT_W:0] served        [CELLS_PER_BANK];
  logic  [READ_COUNT_W:0] served_after;
  logic                   last_copy;
  logic  [           1:0] free_due;
  cell_t [           1:0] free_due_cell;

  assign served_after = served[ADDR_W'(read_cell)] + (READ_COUNT_W + 1)'(read_served);
  assign last_copy = served_after == (READ_COUNT_W + 1)'(read_copies);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CELLS_PER_BANK; i++) begin
        served[i] <= '0;
      end
      free_due <= '0;
    end else begin
      if (read_valid) begin
        served[ADDR_W'(read_cell)] <= last_copy ? '0 : served_after;
      end
      free_due <= {free_due[0], read_valid && last_copy};
    end
    free_due_cell <= {free_due_cell[0], read_cell};
  end

  // a cell is freed once, with the response of the read that serves its last copy
  freed_by_last_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid == free_due[1] && (!free_valid || free_cell == free_due_cell[1]))
  else $error("cell %0d freed other than by its last copy's read", free_cell);

endmodule
