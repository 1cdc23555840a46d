module nt_buffer
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  cfg_t          cfg,
    nt_rx_bus_if.sink     rx,
    nt_wr_done_if.source  wr_done,
    nt_verdict_if.sink    verdict,
    nt_admit_if.server    admit,
    input  port_mask_t    desc_avail,
    nt_bank_rd_if.server  bank_rd,
    nt_free_if.sink       free,
    nt_credit_if.sink     credit,
    output logic          clear_done
);
  assign wr_done.valid = '0;
  assign wr_done.frame = '0;
  assign admit.rsp_valid = 1'b0;
  assign admit.rsp_admit = '0;
  assign bank_rd.rsp_valid = '0;
  assign bank_rd.rsp_data = '0;
  assign bank_rd.rsp_link = '0;
  assign clear_done = 1'b1;
endmodule
