# read by the layout after detailed routing (POST_DETAIL_ROUTE_TCL of syn/pnr/config.mk)

# The steps before the router repair timing on estimated wires, and the routed clock tree came out 13 to
# 18 % faster at BC than those estimates, so outputs that met hold after global routing missed it once
# routed. laypnr's routed repair extracts the routed wires with the same rules as the final report, repairs
# setup and hold on them, routes the changed nets again and keeps a round only if it gains.
set route_args [list -verbose 1]
if {[info exists ::env(DETAILED_ROUTE_END_ITERATION)] && $::env(DETAILED_ROUTE_END_ITERATION) ne ""} {
  lappend route_args -droute_end_iter $::env(DETAILED_ROUTE_END_ITERATION)
}
puts "routed repair: hold margin $::env(PNR_ROUTE_HOLD_MARGIN) ps"
repair_routed_timing -hold_margin $::env(PNR_ROUTE_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] -route_args $route_args
foreach corner $::env(CORNERS) {
  puts "routed repair: setup slack at $corner [format %.1f [worst_slack -max -corner $corner]] ps"
  puts "routed repair: hold slack at $corner [format %.1f [worst_slack -min -corner $corner]] ps"
}
