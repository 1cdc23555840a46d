interface nt_rx_if;
  import nt_pkg::*;

  logic                 valid;
  logic [63:0]          data;
  logic [7:0]           keep;
  logic                 sop;
  logic                 eop;
  rx_status_t           status;
  ptp_time_t            ts;
  elapsed_t             elapsed;
  host_hdr_t            host;

  modport source(output valid, data, keep, sop, eop, status, ts, elapsed, host);
  modport sink(input valid, data, keep, sop, eop, status, ts, elapsed, host);
  modport monitor(input valid, data, keep, sop, eop, status, ts, elapsed, host);
endinterface
