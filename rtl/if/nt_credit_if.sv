interface nt_credit_if #(
    parameter int N = nt_pkg::MAX_CHANNELS
);
  import nt_pkg::*;

  logic [N-1:0]                     valid;
  logic [N-1:0][PORT_W-1:0]         port;
  logic [N-1:0][CLASS_W-1:0]        tclass;
  logic [N-1:0][FRAME_CELLS_W-1:0]  cells;

  modport source(output valid, port, tclass, cells);
  modport sink(input valid, port, tclass, cells);
  modport monitor(input valid, port, tclass, cells);
endinterface
