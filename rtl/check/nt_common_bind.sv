module nt_common_bind;

  bind nt_fifo nt_fifo_check #(
      .DEPTH(DEPTH)
  ) fifo_check (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .pop  (pop),
      .empty(empty),
      .full (full),
      .count(count)
  );

endmodule
