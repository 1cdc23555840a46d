interface nt_verdict_if;
  import nt_pkg::*;

  logic     valid;
  verdict_t result;

  modport source(output valid, result);
  modport sink(input valid, result);
  modport monitor(input valid, result);
endinterface
