module nt_mm_rx
  import nt_mac_pkg::*;
(
    input  logic [63:0] gmii_rxd,
    input  logic [ 7:0] gmii_rxc,
    output logic [63:0] express_rxd,
    output logic [ 7:0] express_rxc,
    output logic [63:0] preempt_rxd,
    output logic [ 7:0] preempt_rxc
);

  // preemption disabled, every frame is express
  assign express_rxd = gmii_rxd;
  assign express_rxc = gmii_rxc;
  assign preempt_rxd = IDLE_WORD;
  assign preempt_rxc = '1;

endmodule
