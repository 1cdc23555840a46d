module nt_time_base
  import nt_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    nt_time_ctl_if.server ctl,
    nt_time_if.source     time_out
);
  assign ctl.now = '0;
  assign time_out.now = '0;
endmodule
