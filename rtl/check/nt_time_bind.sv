module nt_time_bind;

  bind nt_time_copy nt_time_check time_check (
      .clk  (clk),
      .rst_n(rst_n),
      .view (view)
  );

endmodule
