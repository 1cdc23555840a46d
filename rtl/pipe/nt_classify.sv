module nt_classify
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int STREAM_TABLE_SIZE = 4096,
    parameter int METER_COUNT = 1024,
    parameter int FRER_HISTORY = 32,
    parameter int GCL_DEPTH = 64,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_t                        cfg,
    nt_time_if.sink                     time_in,
    nt_req_if.sink                      req,
    nt_verdict_if.source                verdict,
    nt_admit_if.client                  admit,
    nt_enq_if.source                    enq,
    nt_tbl_cmd_if.server                tbl,
    output port_cnt_ev_t [MAX_DEST-1:0] cnt_ev,
    output logic                        clear_done
);
  assign req.ready = '0;
  assign verdict.valid = 1'b0;
  assign verdict.result = '0;
  assign admit.req_valid = 1'b0;
  assign admit.req_dest = '0;
  assign admit.req_class = '0;
  assign admit.req_cells = '0;
  assign enq.valid = 1'b0;
  assign enq.dest = '0;
  assign enq.tclass = '0;
  assign enq.desc = '0;
  assign tbl.req_ready = 1'b1;
  assign tbl.rsp_valid = 1'b0;
  assign tbl.rsp_status = TBL_OK;
  assign tbl.rsp_index = '0;
  assign tbl.rsp_data = '0;
  assign cnt_ev = '0;
  assign clear_done = 1'b1;
endmodule
