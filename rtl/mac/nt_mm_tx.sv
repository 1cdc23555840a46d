module nt_mm_tx (
    input  logic        express_busy,
    input  logic        express_start,
    input  logic [63:0] express_txd,
    input  logic [ 7:0] express_txc,
    input  logic        preempt_busy,
    input  logic [63:0] preempt_txd,
    input  logic [ 7:0] preempt_txc,
    input  logic        preempt_on_line,
    output logic        express_hold,
    output logic        preempt_hold,
    output logic [63:0] gmii_txd,
    output logic [ 7:0] gmii_txc
);

  // preemption disabled, the MACs take turns at frame boundaries with express first
  assign express_hold = preempt_busy;
  assign preempt_hold = express_busy || express_start;

  // The two MACs share one pacing state, so their frames never share a line word; outside
  // frames both send the same idle or fault words.
  assign gmii_txd = preempt_on_line ? preempt_txd : express_txd;
  assign gmii_txc = preempt_on_line ? preempt_txc : express_txc;

endmodule
