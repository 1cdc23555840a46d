module nt_regs_txts_check #(
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pop,
    input logic               head_valid,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] num_accepted,
    input logic               stored,
    input logic               lost
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  logic [COUNT_W:0] filled;

  assign filled = {1'b0, count} + {1'b0, num_accepted};

  no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= (COUNT_W + 1)'(DEPTH));

  pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // an arrival is lost only when the fifo is full
  lost_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> $past(
      filled
  ) == (COUNT_W + 1)'(DEPTH));

  stored_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) stored == ($past(
      rst_n
  ) && $past(
      num_accepted != '0
  )));

endmodule
