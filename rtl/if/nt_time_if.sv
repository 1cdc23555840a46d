interface nt_time_if;
  import nt_pkg::*;

  ptp_time_t now;

  modport source(output now);
  modport sink(input now);
endinterface
