module nt_regs_axil
  import nt_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    nt_axil_if.subordinate axil,

    // register writes
    output logic      wr_valid,
    output reg_addr_t wr_addr,
    output reg_data_t wr_data,
    output reg_strb_t wr_strb,
    input  logic      wr_done,
    input  logic      wr_error,

    // register reads
    output logic      rd_valid,
    output reg_addr_t rd_addr,
    input  logic      rd_done,
    input  reg_data_t rd_data,
    input  logic      rd_error
);

  logic            aw_full;
  reg_addr_t       aw_addr;
  logic            w_full;
  reg_data_t       w_data;
  reg_strb_t       w_strb;
  logic            bvalid;
  logic            wr_waiting;
  logic      [1:0] bresp;

  logic            rd_busy;
  logic            rd_waiting;
  logic            rvalid;
  reg_data_t       rdata;
  logic      [1:0] rresp;

  // protection type is accepted and not checked
  logic            unused_prot;
  assign unused_prot = ^{axil.awprot, axil.arprot};

  // write address and data slots; every handshake output is gated by rst_n so that nothing is
  // taken or answered while reset is asserted, yet transfers start in the first cycle after it
  assign axil.awready = rst_n && !aw_full;
  assign axil.wready = rst_n && !w_full;

  // a write is issued only from the slots, in the cycle after both are full, so that no input of
  // the port reaches the register decode or a unit in the cycle it arrives
  assign wr_valid = aw_full && w_full && !bvalid && !wr_waiting;
  assign wr_addr = aw_addr;
  assign wr_data = w_data;
  assign wr_strb = w_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
    end else if (wr_valid) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
    end else begin
      if (axil.awvalid) begin
        aw_full <= 1'b1;
      end
      if (axil.wvalid) begin
        w_full <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.awvalid && !aw_full) begin
      aw_addr <= axil.awaddr;
    end
    if (axil.wvalid && !w_full) begin
      w_data <= axil.wdata;
      w_strb <= axil.wstrb;
    end
  end

  // write response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_waiting <= 1'b0;
    end else if (wr_done) begin
      wr_waiting <= 1'b0;
    end else if (wr_valid) begin
      wr_waiting <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bresp  <= RESP_OKAY;
    end else if (wr_done) begin
      bvalid <= 1'b1;
      bresp  <= wr_error ? RESP_SLVERR : RESP_OKAY;
    end else if (axil.bready) begin
      bvalid <= 1'b0;
    end
  end

  assign axil.bvalid  = rst_n && bvalid;
  assign axil.bresp   = bresp;

  // read address, one read in flight
  assign axil.arready = rst_n && !rd_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy    <= 1'b0;
      rd_valid   <= 1'b0;
      rd_waiting <= 1'b0;
    end else begin
      rd_valid <= axil.arvalid && !rd_busy;
      if (axil.arvalid && !rd_busy) begin
        rd_busy <= 1'b1;
      end else if (rvalid && axil.rready) begin
        rd_busy <= 1'b0;
      end
      if (axil.arvalid && !rd_busy) begin
        rd_waiting <= 1'b1;
      end else if (rd_done) begin
        rd_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.arvalid && !rd_busy) begin
      rd_addr <= axil.araddr;
    end
  end

  // read response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rdata  <= '0;
      rresp  <= RESP_OKAY;
    end else if (rd_waiting && rd_done) begin
      rvalid <= 1'b1;
      rdata  <= rd_data;
      rresp  <= rd_error ? RESP_SLVERR : RESP_OKAY;
    end else if (axil.rready) begin
      rvalid <= 1'b0;
    end
  end

  assign axil.rvalid = rst_n && rvalid;
  assign axil.rdata  = rdata;
  assign axil.rresp  = rresp;

endmodule
