interface nt_admit_if;
  import nt_pkg::*;

  logic                                   req_valid;
  port_mask_t                             req_dest;
  logic       [MAX_DEST-1:0][CLASS_W-1:0] req_class;
  logic       [FRAME_CELLS_W-1:0]         req_cells;
  logic       [BANK_W-1:0]                req_first_bank;

  logic                                   rsp_valid;
  port_mask_t                             rsp_admit;

  modport client(output req_valid, req_dest, req_class, req_cells, req_first_bank, input rsp_valid, rsp_admit);
  modport server(input req_valid, req_dest, req_class, req_cells, req_first_bank, output rsp_valid, rsp_admit);
  modport monitor(input req_valid, req_dest, req_class, req_cells, req_first_bank, rsp_valid, rsp_admit);
endinterface
