interface nt_txts_if #(
    parameter int N = nt_pkg::MAX_PORTS
);
  import nt_pkg::*;

  logic      [N-1:0]      valid;
  logic      [N-1:0][7:0] tag;
  ptp_time_t [N-1:0]      ts;

  modport source(output valid, tag, ts);
  modport sink(input valid, tag, ts);
endinterface
