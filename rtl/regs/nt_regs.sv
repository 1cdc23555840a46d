module nt_regs
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     init_done,
    nt_axil_if.subordinate           axil,
    output cfg_t                     cfg,
    nt_time_ctl_if.client            time_ctl,
    nt_tbl_cmd_if.client             tbl,
    nt_cnt_rd_if.client              cnt_rd,
    nt_txts_if.sink                  txts,
    input  port_mask_t               link_fault,
    output logic                     irq
);
  assign axil.awready = 1'b0;
  assign axil.wready = 1'b0;
  assign axil.bvalid = 1'b0;
  assign axil.bresp = '0;
  assign axil.arready = 1'b0;
  assign axil.rvalid = 1'b0;
  assign axil.rdata = '0;
  assign axil.rresp = '0;
  assign cfg = '0;
  assign time_ctl.inc_ns = 8'd2;
  assign time_ctl.inc_frac = 32'h8F5C_28F6;
  assign time_ctl.set = 1'b0;
  assign time_ctl.set_value = '0;
  assign time_ctl.adjust = 1'b0;
  assign time_ctl.adjust_ns = '0;
  assign tbl.req_valid = 1'b0;
  assign tbl.req_table = TBL_FDB;
  assign tbl.req_op = TBL_OP_READ;
  assign tbl.req_index = '0;
  assign tbl.req_data = '0;
  assign cnt_rd.req_valid = 1'b0;
  assign cnt_rd.req_index = '0;
  assign irq = 1'b0;
endmodule
