module nt_egress_remark_regs
  import nt_pkg::*;
  import nt_regs_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
           nt_reg_bus_if.device                bus,
    output remark_cfg_t         [MAX_DEST-1:0] remark
);

  localparam logic [7:0] REMARK_CTRL = 8'h00;
  localparam logic [7:0] REMARK_GREEN = 8'h04;
  localparam logic [7:0] REMARK_YELLOW = 8'h08;
  localparam reg_data_t GREEN_RESET = 32'h7654_3210;
  localparam reg_data_t YELLOW_RESET = 32'hFEDC_BA98;

  // registers of the network ports; the host port is never remarked
  reg_data_t [NUM_PORTS-1:0] ctrl;
  reg_data_t [NUM_PORTS-1:0] green;
  reg_data_t [NUM_PORTS-1:0] yellow;

  logic      [          3:0] wr_port;
  logic      [          7:0] wr_offset;
  logic      [          3:0] rd_port;
  logic      [          7:0] rd_offset;
  logic                      wr_mapped;
  logic                      rd_mapped;
  reg_data_t                 rd_value;

  assign wr_port = bus.wr_addr[11:8];
  assign wr_offset = {bus.wr_addr[7:2], 2'b00};
  assign rd_port = bus.rd_addr[11:8];
  assign rd_offset = {bus.rd_addr[7:2], 2'b00};
  assign wr_mapped = wr_port < 4'(NUM_PORTS) &&
      wr_offset inside {REMARK_CTRL, REMARK_GREEN, REMARK_YELLOW};
  assign rd_mapped = rd_port < 4'(NUM_PORTS) &&
      rd_offset inside {REMARK_CTRL, REMARK_GREEN, REMARK_YELLOW};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl   <= '0;
      green  <= {NUM_PORTS{GREEN_RESET}};
      yellow <= {NUM_PORTS{YELLOW_RESET}};
    end else if (bus.wr_valid && wr_mapped) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_port == 4'(p)) begin
          case (wr_offset)
            REMARK_CTRL: ctrl[p] <= merge_strobe(ctrl[p], bus.wr_data, bus.wr_strb) & 32'h3;
            REMARK_GREEN: green[p] <= merge_strobe(green[p], bus.wr_data, bus.wr_strb);
            default: yellow[p] <= merge_strobe(yellow[p], bus.wr_data, bus.wr_strb);
          endcase
        end
      end
    end
  end

  always_comb begin
    rd_value = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rd_port == 4'(p)) begin
        case (rd_offset)
          REMARK_CTRL: rd_value = ctrl[p];
          REMARK_GREEN: rd_value = green[p];
          default: rd_value = yellow[p];
        endcase
      end
    end
  end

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

  always_comb begin
    remark = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      remark[p].green_enable = ctrl[p][0];
      remark[p].yellow_enable = ctrl[p][1];
      remark[p].green = green[p];
      remark[p].yellow = yellow[p];
    end
  end

endmodule
