module nt_ingress_parser_check #(
    parameter int NUM_UNITS = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 valid,
    input logic                 sop,
    input logic                 frame_done,
    input logic [NUM_UNITS-1:0] unit_hit,
    input logic [NUM_UNITS-1:0] unit_arm
);

  // the second IP unit reads the first unit's registers, so they never fire together
  ip_units_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(unit_hit[0] && unit_hit[1]))
  else $error("first two IP capture units fired in one beat");

  // nothing is taken or armed outside the beats of a frame
  no_capture_outside_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_hit != '0 || unit_arm != '0 |-> valid && !sop)
  else $error("capture unit active outside a frame beat");

  result_after_eop :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> !(valid && !sop))
  else $error("frame beat in the cycle after eop");

endmodule
