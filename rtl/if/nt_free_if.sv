interface nt_free_if #(
    parameter int NB = nt_pkg::MAX_BANKS
);
  import nt_pkg::*;

  logic  [NB-1:0] valid;
  cell_t [NB-1:0] cell_index;

  modport source(output valid, cell_index);
  modport sink(input valid, cell_index);
  modport monitor(input valid, cell_index);
endinterface
