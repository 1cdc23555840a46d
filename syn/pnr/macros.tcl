# Register file macros in columns with every pin edge facing left. Each column stands at the right end of
# its slot, so the open core to the left of a column is a channel that only its own pins use; packed macros
# whose pin edges faced each other left router faults at the pins.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
set master [[lindex $macros 0 1] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

# channel from the pins on the west edge and the pitch of the first vertical layer above their layer
set edge_pins 0
set pin_layer ""
foreach term [$master getMTerms] {
  foreach pin [$term getMPins] {
    foreach box [$pin getGeometry] {
      if {[$box xMin] == 0} {
        incr edge_pins
        set pin_layer [$box getTechLayer]
      }
    }
  }
}
set tech [ord::get_db_tech]
set turn_layer [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
set channel [expr {$edge_pins * [$turn_layer getPitch] / double($dbu) + 2 * $halo_x}]

set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_w [expr {[$core dx] / double($dbu)}]
set core_h [expr {[$core dy] / double($dbu)}]

# The first count lets the outer halos pass the core's edges, but every slot needs both of its halos, so
# a count whose slots come out too short is taken one row lower.
set row_limit [expr {int(($core_h + 2 * $halo_y) / ($height + 2 * $halo_y))}]
while {1} {
  set columns [expr {($count + $row_limit - 1) / $row_limit}]
  set rows [expr {($count + $columns - 1) / $columns}]
  if {$row_limit <= 1 || $core_h / $rows >= $height + 2 * $halo_y} {
    break
  }
  incr row_limit -1
}
set slot_w [expr {$core_w / $columns}]
set slot_h [expr {$core_h / $rows}]
puts "macro columns $columns rows $rows channel [format %.2f $channel] um slot [format %.2f $slot_w] um"
if {$slot_w < $width + $channel || $slot_h < $height + 2 * $halo_y} {
  error "$count macros with a [format %.2f $channel] um channel each do not fit the core"
}

# The pin edge is kept 0.080 um past a multiple of 0.144 um (the M3 and M5 pitches), where no M5 track
# runs through the pins. In the first placement, columns at other offsets had M5 tracks over their pins,
# and the vias down to them left 6 to 25 times as many spacing faults.
set phase 0.080
set grid 0.144

# The platform's grid has a pair of M5 supply stripes, 0.312 um wide in all, every 5.4 um from 0.240 um
# into the core. A macro cuts the stripes that it covers, but a pair just west of the pin edge stays and
# hems the pins in: in the stream filters and gates every column whose edge lay 0.07 um east of a pair
# left about 2,200 router faults at its pins, and every column whose edge lay inside a pair none. The
# edge is therefore moved west, a grid step at a time, into a pair, or where that leaves too narrow a
# channel, east into the first pair past the channel.
set stripe_pitch 5.4
set stripe_start 0.240
set inside_min 0.072
set inside_max 0.240

proc stripe_offset {x origin pitch} {
  set into [expr {$x - $origin}]
  return [expr {$into - floor($into / $pitch + 1e-9) * $pitch}]
}
set stripe_origin [expr {$core_x + $stripe_start}]

proc stripe_pair {x step column} {
  upvar stripe_origin origin stripe_pitch pitch inside_min low inside_max high
  set steps 0
  while {[stripe_offset $x $origin $pitch] < $low - 1e-6 || [stripe_offset $x $origin $pitch] > $high + 1e-6} {
    set x [expr {$x + $step}]
    if {[incr steps] > 2 * $pitch / abs($step)} {
      error "no pin edge inside a supply stripe pair found for column $column"
    }
  }
  return $x
}

set index 0
set east_of_last $core_x
foreach entry $macros {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  if {$row == 0} {
    set x [expr {$core_x + ($column + 1) * $slot_w - $width - $halo_x}]
    set x [expr {floor(($x - $phase) / $grid) * $grid + $phase}]
    set x [stripe_pair $x [expr {-$grid}] $column]
    if {$x - $east_of_last < $channel - 1e-6} {
      set x [expr {ceil(($east_of_last + $channel - $phase) / $grid - 1e-6) * $grid + $phase}]
      set x [stripe_pair $x $grid $column]
    }
    if {$x + $width + $halo_x > $core_x + $core_w + 1e-6} {
      error "column $column runs [format %.2f [expr {$x + $width + $halo_x - $core_x - $core_w}]] um past the core"
    }
    set east_of_last [expr {$x + $width}]
  }
  set y [expr {$core_y + $row * $slot_h + ($slot_h - $height) / 2}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0
  incr index
}
