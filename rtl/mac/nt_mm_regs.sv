module nt_mm_regs
  import nt_mm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
           nt_reg_bus_if.device       bus,
    output logic                      preempt_enable,
    output logic                      verify_disable,
    output logic                [1:0] add_frag_size,
    output logic                [7:0] verify_time,
    output logic                      fast_timer,
    input  verify_status_e            verify_status,
    input  logic                      preempt_active,
    input  logic                      hold_active
);

  localparam logic [7:0] ADDR_CTRL = 8'h00;
  localparam logic [7:0] ADDR_VERIFY_TIME = 8'h04;
  localparam logic [7:0] ADDR_STATUS = 8'h08;
  localparam logic [7:0] VERIFY_TIME_RESET = 8'd10;

  logic [ 7:0] wr_offset;
  logic [ 7:0] rd_offset;
  logic        wr_mapped;
  logic        rd_mapped;
  logic [31:0] rd_value;
  logic        unused_addr;

  assign wr_offset = {bus.wr_addr[7:2], 2'b00};
  assign rd_offset = {bus.rd_addr[7:2], 2'b00};
  assign wr_mapped = bus.wr_addr[11:8] == '0
      && wr_offset inside {ADDR_CTRL, ADDR_VERIFY_TIME, ADDR_STATUS};
  assign rd_mapped = bus.rd_addr[11:8] == '0
      && rd_offset inside {ADDR_CTRL, ADDR_VERIFY_TIME, ADDR_STATUS};
  assign unused_addr = ^{bus.wr_addr[1:0], bus.rd_addr[1:0], bus.wr_data, bus.wr_strb};

  // writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preempt_enable <= 1'b0;
      verify_disable <= 1'b0;
      add_frag_size <= '0;
      fast_timer <= 1'b0;
      verify_time <= VERIFY_TIME_RESET;
    end else begin
      if (bus.wr_valid && wr_offset == ADDR_CTRL && bus.wr_addr[11:8] == '0 && bus.wr_strb[0]) begin
        preempt_enable <= bus.wr_data[0];
        verify_disable <= bus.wr_data[1];
        add_frag_size  <= bus.wr_data[5:4];
      end
      if (bus.wr_valid && wr_offset == ADDR_CTRL && bus.wr_addr[11:8] == '0 && bus.wr_strb[1]) begin
        fast_timer <= bus.wr_data[8];
      end
      if (bus.wr_valid && wr_offset == ADDR_VERIFY_TIME && bus.wr_addr[11:8] == '0
          && bus.wr_strb[0]) begin
        verify_time <= bus.wr_data[7:0];
      end
    end
  end

  // reads
  always_comb begin
    case (rd_offset)
      ADDR_CTRL: begin
        rd_value = {23'd0, fast_timer, 2'd0, add_frag_size, 2'd0, verify_disable, preempt_enable};
      end
      ADDR_VERIFY_TIME: rd_value = {24'd0, verify_time};
      default: rd_value = {26'd0, hold_active, preempt_active, 1'b0, verify_status};
    endcase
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

endmodule
