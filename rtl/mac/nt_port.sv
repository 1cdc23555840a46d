module nt_port
  import nt_pkg::*;
#(
    parameter int PORT_INDEX = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init_done,
    input  logic [63:0]        gmii_rxd,
    input  logic [ 7:0]        gmii_rxc,
    output logic [63:0]        gmii_txd,
    output logic [ 7:0]        gmii_txc,
    nt_time_if.sink            time_in,
    input  port_cfg_t          cfg,
    nt_rx_if.source            rx_express,
    nt_rx_if.source            rx_preempt,
    nt_stream_if.sink          tx_express,
    nt_stream_if.sink          tx_preempt,
    output logic               tx_ts_valid,
    output logic [7:0]         tx_ts_tag,
    output ptp_time_t          tx_ts,
    output logic               link_fault,
    output port_cnt_ev_t       cnt_ev
);
  assign gmii_txd = {8{8'h07}};
  assign gmii_txc = 8'hFF;
  assign rx_express.valid = 1'b0;
  assign rx_express.data = '0;
  assign rx_express.keep = '0;
  assign rx_express.sop = 1'b0;
  assign rx_express.eop = 1'b0;
  assign rx_express.status = '0;
  assign rx_express.ts = '0;
  assign rx_express.host = '0;
  assign rx_preempt.valid = 1'b0;
  assign rx_preempt.data = '0;
  assign rx_preempt.keep = '0;
  assign rx_preempt.sop = 1'b0;
  assign rx_preempt.eop = 1'b0;
  assign rx_preempt.status = '0;
  assign rx_preempt.ts = '0;
  assign rx_preempt.host = '0;
  assign tx_express.ready = 1'b1;
  assign tx_preempt.ready = 1'b1;
  assign tx_ts_valid = 1'b0;
  assign tx_ts_tag = '0;
  assign tx_ts = '0;
  assign link_fault = 1'b0;
  assign cnt_ev = '0;
endmodule
