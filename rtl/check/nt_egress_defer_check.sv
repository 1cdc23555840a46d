module nt_egress_defer_check #(
    parameter int DEPTH   = 16,
    parameter int COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] push,
    input logic               take,
    input logic               head_valid,
    input logic [COUNT_W-1:0] count
);

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(push[0]) + 32'(push[1]) - 32'(take) <= DEPTH)
  else $error("deferred count FIFO overflows");

  take_from_head :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> head_valid)
  else $error("deferred count taken from an empty FIFO");

endmodule
