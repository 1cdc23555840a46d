# read by the router before the pins are placed

# Outputs that a RAM's read drives in the cycle that the neighbour takes them are kept on the west edge
# beside that RAM's macros, which face west. Placed freely, the stream filters and gates put the meter
# index outputs on the far edge from the filter table, 600 um of repeated wire after the read.
if {$::env(PNR_EDGE_PINS) ne ""} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set low ""
  set high ""
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock] || ![string match $::env(PNR_EDGE_MACROS) [$inst getName]]} {
      continue
    }
    set box [$inst getBBox]
    set bottom [expr {[$box yMin] / double($dbu)}]
    set top [expr {[$box yMax] / double($dbu)}]
    if {$low eq "" || $bottom < $low} {
      set low $bottom
    }
    if {$high eq "" || $top > $high} {
      set high $top
    }
  }
  if {$low eq ""} {
    error "no macro matches $::env(PNR_EDGE_MACROS)"
  }

  set names {}
  foreach pattern $::env(PNR_EDGE_PINS) {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} {
      error "no port matches $pattern"
    }
    foreach port $ports {
      lappend names [get_name $port]
    }
  }
  set region [format "left:%.1f-%.1f" $low $high]
  puts "pins: [llength $names] pins on $region"
  set_io_pin_constraint -pin_names $names -region $region

  # With those pins held, the placer put the clock input in a corner of the die, and the tree reached its
  # registers 871 to 939 ps after the edge at WC, where it had reached them from 645 ps with the clock
  # input near the middle of an edge. The clock input is kept at the middle of the south edge.
  set middle [expr {[[$block getDieArea] xCenter] / double($dbu)}]
  set_io_pin_constraint -pin_names clk -region [format "bottom:%.1f-%.1f" [expr {$middle - 5}] [expr {$middle + 5}]]
}
