# 390.625 MHz, the 25GBASE-R PCS interface rate
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
# Jitter does not enter a hold check, which compares an edge with itself, so hold keeps only a margin
# for skew beyond the built tree's.
set hold_uncertainty 20
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set port_clock clk

# setup budget
# A path from one unit's register to another's is the driver's share up to its output, the wire and the
# receiver's share from its input, and the three add up to the period. The wire takes 300 ps, a repeated
# wire of about 0.4 mm at the slow corner with the platform's wire resistance and capacitance, so units
# joined by a port must be placed with the two pins that close, and a longer wire needs a register in the
# RTL. The two sides take half of the rest each, so the maximum delay of a port is the neighbour's share
# plus the wire.
set wire_budget 300
set port_max [expr {($clock_period + $wire_budget) / 2}]

# hold budget
# The earliest change at an input comes from a neighbour's register at the low end of a tree like the
# unit's own (100 ps at WC, about half that at BC) after its clock to output (33 ps at BC). One SDC times
# both corners, so the fast corner's value serves both. Every output is checked against the same value,
# so a wire of no delay between two units meets what the receiver assumes, and the output delay gives
# back the hold uncertainty, which the receiver's own check already takes.
set port_min 80

# Beside a unit whose own tree is far deeper than 200 ps, the neighbours' registers hang as deep on the
# chip's tree, so the port delays are given against a virtual clock that carries the extra latency
# (PNR_NEIGHBOUR_LATENCY in units.mk, the slow corner's value). It is set as source latency, because the
# network latency of a virtual clock is dropped once the clocks are propagated. That tree is about half
# as deep at BC too, and one SDC holds one early and one late value for both corners, so the early
# arrival takes the fast corner's latency and the late arrival the slow corner's. Input hold and output
# setup then see the neighbour no later, and input setup and output hold no earlier, than at either
# corner.
set fast_share 0.5
if {[info exists ::env(PNR_NEIGHBOUR_LATENCY)] && $::env(PNR_NEIGHBOUR_LATENCY) > 0} {
  set port_clock clk_neighbour
  create_clock -name $port_clock -period $clock_period
  set_clock_latency -source -max $::env(PNR_NEIGHBOUR_LATENCY) [get_clocks $port_clock]
  set_clock_latency -source -min [expr {$::env(PNR_NEIGHBOUR_LATENCY) * $fast_share}] \
    [get_clocks $port_clock]
  set_clock_uncertainty -setup 50 [get_clocks $port_clock]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks $port_clock]
}

set_input_delay -max $port_max -clock $port_clock $data_inputs
set_input_delay -min $port_min -clock $port_clock $data_inputs
set_output_delay -max $port_max -clock $port_clock [all_outputs]
set_output_delay -min [expr {$hold_uncertainty - $port_min}] -clock $port_clock [all_outputs]

# A combinational path from an input to an output joins two other units' registers in one cycle, and the
# shares above leave it no time, so it is given 800 ps of its own, on top of the two port delays that the
# exception still counts. The whole path from register to register is timed by the synthesis of the bridge,
# not here.
set feedthrough_budget 800
set_max_delay [expr {2 * $port_max + $feedthrough_budget}] -from $data_inputs -to [all_outputs]
