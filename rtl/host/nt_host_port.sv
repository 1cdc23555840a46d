module nt_host_port
  import nt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         init_done,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [63:0]  s_axis_tdata,
    input  logic [ 7:0]  s_axis_tkeep,
    input  logic         s_axis_tlast,
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic [63:0]  m_axis_tdata,
    output logic [ 7:0]  m_axis_tkeep,
    output logic         m_axis_tlast,
    nt_time_if.sink      time_in,
    nt_rx_if.source      rx,
    nt_stream_if.sink    tx,
    output port_cnt_ev_t cnt_ev
);
  assign s_axis_tready = 1'b0;
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = '0;
  assign m_axis_tkeep = '0;
  assign m_axis_tlast = 1'b0;
  assign rx.valid = 1'b0;
  assign rx.data = '0;
  assign rx.keep = '0;
  assign rx.sop = 1'b0;
  assign rx.eop = 1'b0;
  assign rx.status = '0;
  assign rx.ts = '0;
  assign rx.host = '0;
  assign tx.ready = 1'b1;
  assign cnt_ev = '0;
endmodule
