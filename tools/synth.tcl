# usage: gatesyn tools/synth.tcl OUT_DIR FILE_LIST SDC THREADS TOP [NAME=VALUE ..]
lassign $argv out_dir file_list sdc_file threads top
set parameters [lrange $argv 5 end]

set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set slow_libs [list \
    $platform/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $platform/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $platform/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $platform/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $platform/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set macros {fakeregfile_128x64}

file mkdir $out_dir
set_thread_count $threads

# cell libraries first, since the first sets the time unit, then the macros
read_liberty $slow_libs
foreach macro $macros {
  read_liberty $platform/$macro.lib
}

# the design's own file list, with the simulation models of the macros left as black boxes
set files {}
set list_dir [file dirname $file_list]
proc read_list {path} {
  set result {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend result {*}[read_list [string trim [string range $line 3 end]]]
    } else {
      lappend result $line
    }
  }
  close $handle
  return $result
}
set files [read_list $file_list]

set options [list -top $top]
foreach macro $macros {
  lappend options -blackbox $macro
}
# Modules left out of the layout of their parent's own logic (SYNTH_BOXES) are black boxes, named
# box__hash by their parameters so that the stages and the reference can tell their variants apart.
# SYNTH_KEEP names modules that stay whole with the ports of their text, for a child whose instances
# can't all be black boxes.
set boxes {}
if {[info exists ::env(SYNTH_BOXES)]} {
  set boxes $::env(SYNTH_BOXES)
}
foreach box $boxes {
  lappend options -blackbox $box
}
if {[llength $boxes] > 0} {
  lappend options -boxes_by_parameters
}
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
# The bridge's reset stages are equal registers, one for each unit, and would be joined into one net
# of several hundred thousand loads. Every other equal register of the bridge stays too, such as the
# copies of the time.
if {$top eq "nt_bridge"} {
  set_keep_registers
}
read_rtl {*}$options {*}$files
set_design_rules -same_polarity

link_design $top
read_sdc $sdc_file

# A share of the period below one leaves every path that much slack in the estimate. The whole
# design is built that way, because its estimate moves by tens of picoseconds between runs.
if {[info exists ::env(SYNTH_AIM)]} {
  set_layout_estimate -figures [list aim $::env(SYNTH_AIM)]
}

# the inner stages guide the equivalence checker and leave the netlist as it is
synthesize -effort medium -goal speed -stages $out_dir/stages

write_verilog $out_dir/$top.v
# the ports of the black boxes, with their directions, in $top.ref.v.boxes, and the Liberty files read,
# for the cells' pin directions
if {[llength $boxes] > 0} {
  write_reference $out_dir/$top.ref.v
  set handle [open $out_dir/liberty.txt w]
  puts $handle [join $slow_libs "\n"]
  foreach macro $macros {
    puts $handle $platform/$macro.lib
  }
  close $handle
}
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_count 20 -group_path_count 20 -format end > $out_dir/endpoints.rpt
report_checks -path_count 1 > $out_dir/worst_path.rpt

# reset stages of the bridge
if {$top eq "nt_bridge"} {
  report_checks -from [get_ports rst_n] -path_count 1 > $out_dir/reset_pin.rpt
  set unit_resets [get_cells {rst_pin_n$* *_rst_n$* port_rst_n\[*\]$* port_time_rst_n\[*\]$*}]
  report_checks -from $unit_resets -path_count 40 -group_path_count 40 -format end > $out_dir/reset_units.rpt
  report_checks -from $unit_resets -path_count 1 >> $out_dir/reset_units.rpt
}

