module tb_nt_bridge #(
    parameter int NUM_PORTS = 8,
    parameter int STREAM_TABLE_SIZE = 4096,
    parameter int METER_COUNT = 1024,
    parameter int FRER_HISTORY = 32,
    parameter int GCL_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_PORTS-1:0][63:0] gmii_rxd,
    input  logic [NUM_PORTS-1:0][ 7:0] gmii_rxc,
    output logic [NUM_PORTS-1:0][63:0] gmii_txd,
    output logic [NUM_PORTS-1:0][ 7:0] gmii_txc,

    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    input  logic [63:0] s_axis_tdata,
    input  logic [ 7:0] s_axis_tkeep,
    input  logic        s_axis_tlast,

    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic [ 7:0] m_axis_tkeep,
    output logic        m_axis_tlast,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq
);

  nt_bridge #(
      .NUM_PORTS        (NUM_PORTS),
      .STREAM_TABLE_SIZE(STREAM_TABLE_SIZE),
      .METER_COUNT      (METER_COUNT),
      .FRER_HISTORY     (FRER_HISTORY),
      .GCL_DEPTH        (GCL_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .gmii_rxd      (gmii_rxd),
      .gmii_rxc      (gmii_rxc),
      .gmii_txd      (gmii_txd),
      .gmii_txc      (gmii_txc),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // one instance of every bind module in the checker list, written by the build
  `include "bind_instances.svh"

endmodule
