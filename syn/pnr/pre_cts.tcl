# read by the router before the clock tree is built
source [file join [file dirname [info script]] repair.tcl]

# the tree builder's skew bound is a command of the router's own
if {$::env(PNR_TREE_SKEW) > 0} {
  source [file join [file dirname [info script]] .. .. tools pnr_tree.tcl]
}
