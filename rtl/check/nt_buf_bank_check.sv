module nt_buf_bank_check #(
    parameter int NUM_LINES = 9
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LINES-1:0] write_valid
);

  one_line_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_valid));

endmodule
