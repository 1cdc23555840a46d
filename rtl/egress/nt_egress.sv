module nt_egress
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_t                        cfg,
    nt_time_if.sink                     time_in,
    nt_enq_if.sink                      enq,
    output port_mask_t                  desc_avail,
    nt_bank_rd_if.client                bank_rd,
    nt_free_if.source                   free,
    nt_credit_if.source                 credit,
    nt_stream_bus_if.source             tx,
    input  port_mask_t                  link_fault,
    output port_cnt_ev_t [MAX_DEST-1:0] cnt_ev,
    output logic                        clear_done
);
  assign desc_avail = '1;
  assign bank_rd.req_valid = '0;
  assign bank_rd.req_cell = '0;
  assign free.valid = '0;
  assign free.cell_index = '0;
  assign credit.valid = '0;
  assign credit.port = '0;
  assign credit.tclass = '0;
  assign credit.cells = '0;
  assign tx.valid = '0;
  assign tx.data = '0;
  assign tx.keep = '0;
  assign tx.sop = '0;
  assign tx.eop = '0;
  assign tx.err = '0;
  assign tx.meta = '0;
  assign cnt_ev = '0;
  assign clear_done = 1'b1;
endmodule
