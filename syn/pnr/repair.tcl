# read by the router before the clock tree and before global routing

# Setup margin from the clock tree on. The routed tree reaches registers sooner than its estimates, which
# costs the paths from inputs setup slack once routed. Before the tree the clocks are ideal, and a margin
# there only changes the netlist that is placed.
if {$::env(PNR_SETUP_MARGIN) > 0} {
  set ::env(SETUP_SLACK_MARGIN) $::env(PNR_SETUP_MARGIN)
}

# The flow stops hold repair once its buffers reach 20 % of the cells, with a warning. A unit with
# PNR_HOLD_BUFFER_PERCENT has the repairs take that limit instead, and reaching it stops the run.
set limit $::env(PNR_HOLD_BUFFER_PERCENT)
if {$limit > 0 && [llength [info procs repair_timing_flow]] == 0} {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper {args} {
    repair_timing_flow {*}$args -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT)
  }
}
