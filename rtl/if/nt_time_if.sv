interface nt_time_if;
  import nt_pkg::*;

  ptp_time_t now;
  // first cycle showing the result of a set or an adjustment
  logic      jump;
  // nanoseconds from this cycle's time to the next one's unless a set or adjustment intervenes
  logic [8:0] step_ns;
  // step_ns of the next cycle, from the time base's next values rather than a register
  logic [8:0] step_ns_next;
  // elapsed count of this cycle, and of the cycle ELAPSED_LEAD cycles later
  elapsed_t  elapsed;
  elapsed_t  elapsed_ahead;

  modport source(output now, jump, step_ns, step_ns_next, elapsed, elapsed_ahead);
  modport sink(input now, jump, step_ns, step_ns_next, elapsed, elapsed_ahead);
endinterface
