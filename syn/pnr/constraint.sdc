# 390.625 MHz, the 25GBASE-R PCS interface rate
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
# Jitter does not enter a hold check, which compares an edge with itself, so hold keeps only a margin
# for skew beyond the built tree's.
set_clock_uncertainty -hold 20 [get_clocks clk]

# A unit's neighbours launch and capture in their own registers, and the wire between them can cross
# the die, so a third of the period is kept for each side. The earliest input comes from a register at
# the end of a clock tree like the unit's own (100 to 200 ps at the slow corner) plus its clock to
# output time, which the minimum input delay stands for, because the clock of this unit is propagated
# and its inputs are not.
set data_inputs [all_inputs -no_clocks]
set port_clock clk

# Beside a unit whose own tree is far deeper than that, the neighbours' registers hang as deep on the
# chip's tree, so the port delays are given against a virtual clock that carries the extra latency
# (PNR_NEIGHBOUR_LATENCY in units.mk). The maximum delays take it too, so setup is timed against the same
# neighbour. It is set as source latency, because the network latency of a virtual clock is dropped once
# the clocks are propagated. One SDC holds one value for both corners, and -min and -max only split it
# into the early and the late arrival at every corner, the late one timing both an input's setup and an
# output's hold, so the BC hold of the outputs is kept by a second repair instead (port_hold.tcl).
if {[info exists ::env(PNR_NEIGHBOUR_LATENCY)] && $::env(PNR_NEIGHBOUR_LATENCY) > 0} {
  set port_clock clk_neighbour
  create_clock -name $port_clock -period $clock_period
  set_clock_latency -source $::env(PNR_NEIGHBOUR_LATENCY) [get_clocks $port_clock]
  set_clock_uncertainty -setup 50 [get_clocks $port_clock]
  set_clock_uncertainty -hold 20 [get_clocks $port_clock]
}

set_input_delay -max 850 -clock $port_clock $data_inputs
set_input_delay -min 200 -clock $port_clock $data_inputs
set_output_delay -max 850 -clock $port_clock [all_outputs]
set_output_delay -min 50 -clock $port_clock [all_outputs]
