module nt_reg_bus_ack (
    input logic                       clk,
    input logic                       rst_n,
          nt_reg_bus_if.device        bus,
    input logic                       wr_mapped,
    input logic                       wr_hold,
    input logic                       wr_done,
    input logic                       rd_mapped,
    input logic                [31:0] rd_value
);

  // a held write is answered later by wr_done, without error
  logic wr_now;

  assign wr_now = bus.wr_valid && !wr_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus.wr_ack  <= 1'b0;
      bus.wr_err  <= 1'b0;
      bus.rd_ack  <= 1'b0;
      bus.rd_err  <= 1'b0;
      bus.rd_data <= '0;
    end else begin
      bus.wr_ack  <= wr_now || wr_done;
      bus.wr_err  <= wr_now && !wr_mapped;
      bus.rd_ack  <= bus.rd_valid;
      bus.rd_err  <= bus.rd_valid && !rd_mapped;
      bus.rd_data <= bus.rd_valid && rd_mapped ? rd_value : '0;
    end
  end

endmodule
