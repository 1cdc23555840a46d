interface nt_time_ctl_if;
  import nt_pkg::*;

  logic [7:0]  inc_ns;
  logic [31:0] inc_frac;
  logic        set;
  ptp_time_t   set_value;
  logic        adjust;
  logic [31:0] adjust_ns;
  ptp_time_t   now;

  modport client(output inc_ns, inc_frac, set, set_value, adjust, adjust_ns, input now);
  modport server(input inc_ns, inc_frac, set, set_value, adjust, adjust_ns, output now);
endinterface
