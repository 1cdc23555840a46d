interface nt_bank_rd_if #(
    parameter int NB = nt_pkg::MAX_BANKS
);
  import nt_pkg::*;

  logic  [NB-1:0]                req_valid;
  cell_t [NB-1:0]                req_cell;

  logic  [NB-1:0]                rsp_valid;
  logic  [NB-1:0][CELL_BITS-1:0] rsp_data;
  cell_t [NB-1:0]                rsp_link;

  modport client(output req_valid, req_cell, input rsp_valid, rsp_data, rsp_link);
  modport server(input req_valid, req_cell, output rsp_valid, rsp_data, rsp_link);
  modport monitor(input req_valid, req_cell, rsp_valid, rsp_data, rsp_link);
endinterface
