interface nt_rx_bus_if #(
    parameter int N = nt_pkg::MAX_CHANNELS
);
  import nt_pkg::*;

  logic       [N-1:0]       valid;
  logic       [N-1:0][63:0] data;
  logic       [N-1:0][ 7:0] keep;
  logic       [N-1:0]       sop;
  logic       [N-1:0]       eop;
  rx_status_t [N-1:0]       status;
  ptp_time_t  [N-1:0]       ts;
  elapsed_t   [N-1:0]       elapsed;
  host_hdr_t  [N-1:0]       host;

  modport source(output valid, data, keep, sop, eop, status, ts, elapsed, host);
  modport sink(input valid, data, keep, sop, eop, status, ts, elapsed, host);
  modport monitor(input valid, data, keep, sop, eop, status, ts, elapsed, host);
endinterface
