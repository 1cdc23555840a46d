module nt_stats
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  port_cnt_ev_t [MAX_DEST-1:0]  events,
    nt_cnt_rd_if.server                  rd,
    output logic                         clear_done
);
  assign rd.req_ready = 1'b1;
  assign rd.rsp_valid = 1'b0;
  assign rd.rsp_data = '0;
  assign clear_done = 1'b1;
endmodule
