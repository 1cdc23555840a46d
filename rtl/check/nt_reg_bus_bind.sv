module nt_reg_bus_bind;

  bind nt_reg_bus_ack nt_reg_bus_ack_check u_ack_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(bus.wr_valid),
      .wr_hold (wr_hold),
      .wr_done (wr_done),
      .wr_ack  (bus.wr_ack),
      .wr_err  (bus.wr_err),
      .rd_valid(bus.rd_valid),
      .rd_ack  (bus.rd_ack),
      .rd_err  (bus.rd_err),
      .rd_data (bus.rd_data)
  );

endmodule
