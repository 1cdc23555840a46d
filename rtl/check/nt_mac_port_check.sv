module nt_mac_port_check
  import nt_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    express_on_line,
    input logic                    preempt_on_line,
    input logic                    express_busy,
    input logic                    preempt_busy,
    input logic                    express_ts_valid,
    input logic                    preempt_ts_valid,
    input logic [PORT_CNT_NUM-1:0] express_rx_inc,
    input logic [PORT_CNT_NUM-1:0] preempt_rx_inc,
    input logic [PORT_CNT_NUM-1:0] express_tx_inc,
    input logic [PORT_CNT_NUM-1:0] preempt_tx_inc,
    input logic [            63:0] gmii_txd,
    input logic [             7:0] gmii_txc
);

  // the two transmit MACs take turns on the line
  one_mac_on_line :
  assert property (@(posedge clk) disable iff (!rst_n) !(express_on_line && preempt_on_line));

  one_mac_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !(express_busy && preempt_busy));

  one_timestamp :
  assert property (@(posedge clk) disable iff (!rst_n) !(express_ts_valid && preempt_ts_valid));

  // counter events are merged by OR, so no two sources may meet
  counters_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((express_rx_inc & preempt_rx_inc) | (express_tx_inc & preempt_tx_inc)) == '0);

  // during reset the line carries idle
  idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> gmii_txc == 8'hFF && gmii_txd == {8{8'h07}});

endmodule
