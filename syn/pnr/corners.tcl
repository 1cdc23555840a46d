# read by the router after the final stage is loaded with its timing
foreach corner $::env(CORNERS) {
  puts "pnr setup $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts "pnr hold $corner [format %.1f [worst_slack -min -corner $corner]]"
}

# signal nets with a driver and a load but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr unrouted $unrouted"

# design rules on the final layout, since the routed repair routes nets again after the router's own count
set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
drt::check_drc -output_file $drc_file
set violations 0
set handle [open $drc_file]
set text [read $handle]
close $handle
foreach line [split $text "\n"] {
  if {[string match "violation type*" [string trim $line]]} {
    incr violations
  }
}
if {$violations == 0 && [string trim $text] ne ""} {
  puts "pnr drc report not read"
} else {
  puts "pnr drc $violations"
}
exit
