interface nt_wr_done_if #(
    parameter int N = nt_pkg::MAX_CHANNELS
);
  import nt_pkg::*;

  logic   [N-1:0] valid;
  frame_t [N-1:0] frame;

  modport source(output valid, frame);
  modport sink(input valid, frame);
  modport monitor(input valid, frame);
endinterface
