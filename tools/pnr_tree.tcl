# read before the clock tree of a unit with PNR_TREE_SKEW in syn/pnr/units.mk (ps)

# laypnr's tree builder spends skew on timing unless -max_skew bounds it. Without the bound, units with
# macros had registers up to 400 ps apart on the tree, and the hold repair padded each input to the
# latest of them.
set ::env(CTS_ARGS) [list -sink_clustering_enable -repair_clock_nets -max_skew $::env(PNR_TREE_SKEW)]
puts "tree: skew bound of $::env(PNR_TREE_SKEW) ps"
