module nt_fifo_check #(
    parameter int DEPTH = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("fifo push while full");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("fifo pop while empty");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

endmodule
