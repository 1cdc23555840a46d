module nt_reg_bus_null (
    input logic                clk,
    input logic                rst_n,
          nt_reg_bus_if.device bus
);

  // a region without registers answers every access with an error
  logic unused_fields;

  assign unused_fields = ^{bus.wr_addr, bus.wr_data, bus.wr_strb, bus.rd_addr};

  nt_reg_bus_ack u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .wr_mapped(1'b0),
      .wr_hold  (1'b0),
      .wr_done  (1'b0),
      .rd_mapped(1'b0),
      .rd_value ('0)
  );

endmodule
