# read by the router at the end of the clock tree stage

# The routed tree comes out faster than its estimates, while the neighbour latency of the port delays
# stays, so at BC the outputs lose the hold slack that the repair kept (nt_filter_gate: 53 ps after the
# tree, 85 ps after global route, -29 ps routed). A unit with PNR_PORT_HOLD_MARGIN has its outputs
# repaired once more against a neighbour that much later, and the late latency of constraint.sdc is then
# set back, so the margin only steers the repair and every check stays on the budget.
set margin $::env(PNR_PORT_HOLD_MARGIN)
if {$margin > 0} {
  set latency $::env(PNR_NEIGHBOUR_LATENCY)
  if {$latency <= 0 || [llength [get_clocks -quiet clk_neighbour]] == 0} {
    error "PNR_PORT_HOLD_MARGIN needs the neighbour clock of PNR_NEIGHBOUR_LATENCY"
  }

  # the late latency alone times the capture of an output's hold check
  set_clock_latency -source -max [expr {$latency + $margin}] [get_clocks clk_neighbour]
  puts "port hold: outputs repaired against a neighbour latency of [expr {$latency + $margin}] ps"
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
  set_clock_latency -source -max $latency [get_clocks clk_neighbour]

  detailed_placement
  check_placement -verbose
  foreach corner $::env(CORNERS) {
    puts "port hold: hold slack at $corner [format %.1f [worst_slack -min -corner $corner]] ps"
  }
}
