interface nt_req_if #(
    parameter int N = nt_pkg::MAX_CHANNELS
);
  import nt_pkg::*;

  logic         [N-1:0] valid;
  logic         [N-1:0] ready;
  ingress_req_t [N-1:0] req;

  modport source(output valid, req, input ready);
  modport sink(input valid, req, output ready);
  modport monitor(input valid, ready, req);
endinterface
