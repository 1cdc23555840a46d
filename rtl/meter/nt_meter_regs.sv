module nt_meter_regs
  import nt_meter_pkg::*;
#(
    parameter int METER_COUNT = 1024
) (
    input logic                             clk,
    input logic                             rst_n,
          nt_reg_bus_if.device              bus,
    input logic                [TIME_W-1:0] read_time
);

  localparam logic [31:0] INFO_VALUE = {8'(BURST_W), 8'(FRAC_W), 16'(METER_COUNT)};

  logic        wr_mapped;
  logic        rd_mapped;
  logic [31:0] rd_value;

  // both registers are read-only, so a write only checks its address
  logic        unused_write;

  assign unused_write = ^{bus.wr_data, bus.wr_strb, bus.wr_addr[1:0], bus.rd_addr[1:0]};

  assign wr_mapped = bus.wr_addr[11:2] == METER_INFO[11:2] ||
      bus.wr_addr[11:2] == METER_READ_TIME[11:2];
  assign rd_mapped = bus.rd_addr[11:2] == METER_INFO[11:2] ||
      bus.rd_addr[11:2] == METER_READ_TIME[11:2];
  assign rd_value = bus.rd_addr[11:2] == METER_INFO[11:2] ? INFO_VALUE : read_time;

  nt_reg_bus_ack u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .wr_mapped(wr_mapped),
      .wr_hold  (1'b0),
      .wr_done  (1'b0),
      .rd_mapped(rd_mapped),
      .rd_value (rd_value)
  );

endmodule
