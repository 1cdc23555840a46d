interface nt_rx_if;
  import nt_pkg::*;

  logic                 valid;
  logic [63:0]          data;
  logic [7:0]           keep;
  logic                 sop;
  logic                 eop;
  rx_status_t           status;
  ptp_time_t            ts;
  host_hdr_t            host;

  modport source(output valid, data, keep, sop, eop, status, ts, host);
  modport sink(input valid, data, keep, sop, eop, status, ts, host);
  modport monitor(input valid, data, keep, sop, eop, status, ts, host);
endinterface
