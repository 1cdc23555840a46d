module nt_ingress
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input logic         clk,
    input logic         rst_n,
    nt_rx_bus_if.sink   rx,
    nt_wr_done_if.sink  wr_done,
    nt_req_if.source    req
);
  assign req.valid = '0;
  assign req.req = '0;
endmodule
