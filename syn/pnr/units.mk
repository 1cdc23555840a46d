# Units laid out one at a time: top module, parameters, core utilization in percent and, where set, the
# hold repair margin and the neighbours' clock latency for the port delays at WC, both in ps. Units that are
# mostly RAM macros get a lower utilization, because the macros' pins sit close together on one edge and
# need routing room in front of it, and the register file's 6,357 ports and the ingress's 17,937 need the
# die's edge.
PNR_UNITS = time port host ingress $(CLASSIFY_PARTS) vlan fdb streamid filter meter frer buffer $(EGRESS_PARTS) \
  regs stats bridge_body
CLASSIFY_PARTS = classify_arb classify_maint classify_delay classify_decide classify_body
EGRESS_PARTS = egress_channel egress_dest egress_arb egress_deferarb egress_remark egress_count egress_schedregs \
  egress_body

PNR_TOP_time = nt_time_base
PNR_PARAMS_time =
PNR_UTIL_time = 40

PNR_TOP_port = nt_port
PNR_PARAMS_port = PORT_INDEX=0
PNR_UTIL_port = 40

PNR_TOP_host = nt_host_port
PNR_PARAMS_host =
PNR_UTIL_host = 40

PNR_TOP_ingress = nt_ingress
PNR_PARAMS_ingress = NUM_PORTS=4
PNR_UTIL_ingress = 20

# The classification pipeline's own stages, at four ports. Their ports are records and the whole
# configuration, thousands of bits for a few hundred to a few thousand cells, so the die is sized by its
# edge: every port takes a track of its own.
PNR_TOP_classify_arb = nt_ingress_arb
PNR_PARAMS_classify_arb = NUM_PORTS=4
PNR_UTIL_classify_arb = 1

PNR_TOP_classify_maint = nt_maint_sched
PNR_PARAMS_classify_maint =
PNR_UTIL_classify_maint = 2

# the longest delay line, the three stream identification stages of a 456-bit frame record
PNR_TOP_classify_delay = nt_pipe_delay
PNR_PARAMS_classify_delay = WIDTH=456 DEPTH=3
PNR_UTIL_classify_delay = 20

PNR_TOP_classify_decide = nt_fwd_decide
PNR_PARAMS_classify_decide = NUM_PORTS=4
PNR_UTIL_classify_decide = 2

PNR_TOP_vlan = nt_vlan
PNR_PARAMS_vlan = NUM_PORTS=4
PNR_UTIL_vlan = 20

PNR_TOP_fdb = nt_fdb
PNR_PARAMS_fdb =
PNR_UTIL_fdb = 25

PNR_TOP_streamid = nt_stream_id
PNR_PARAMS_streamid = NUM_PORTS=4 STREAM_TABLE_SIZE=1024
# At 20% the table with the clear of every tile left 234 router faults, 232 of them at the macros' pin
# edges, where the global route stayed over capacity, so the core is larger. At 15% the hold buffers that
# bring the inputs past a tree of 377 to 395 ps left the global route over capacity at a macro column.
PNR_UTIL_streamid = 12

PNR_TOP_filter = nt_filter_gate
PNR_PARAMS_filter = METER_COUNT=256 GCL_DEPTH=16
PNR_UTIL_filter = 30
# Without a bound the tree builder put the registers 526 to 962 ps after the edge at WC, the macros at the
# late end, so the table's read reached meter_early_index late, and the hold repair padded the inputs to
# the latest register.
PNR_TREE_SKEW_filter = 100
# The filter table's read leaves as the meter index in the cycle that the meter takes it, so those
# outputs stand on the west edge beside the table's macros (pins.tcl).
PNR_EDGE_PINS_filter = meter_early_valid meter_early_index*
PNR_EDGE_MACROS_filter = u_filter.u_filter.*
# The unbounded tree over the 302 macros reached its earliest registers 536 ps after the edge at the slow
# corner, so the port delays follow a neighbour 436 ps later. The bounded tree reaches them 614 to 692 ps
# after the edge, and the value is kept (README, section Port delays). Hold is repaired to 30 ps, as for
# the buffer.
PNR_NEIGHBOUR_LATENCY_filter = 436
PNR_HOLD_MARGIN_filter = 30
# The late neighbour latency times the outputs' hold at both corners, and the routed tree is faster at BC
# than its estimate after the tree is built, so outputs whose hold met there by 53 ps missed by 29 ps once
# routed. The outputs are therefore repaired once more against a neighbour 100 ps later (port_hold.tcl).
PNR_PORT_HOLD_MARGIN_filter = 100

PNR_TOP_meter = nt_meter
PNR_PARAMS_meter = METER_COUNT=256
# At 40% the slots of its four macro columns were 3 um wider than a macro and its channel, less than the
# 5.4 um between supply stripe pairs, so a pin edge could not be moved into a pair.
PNR_UTIL_meter = 35

PNR_TOP_frer = nt_frer
PNR_PARAMS_frer = FRER_HISTORY=2
# at 30% the core of this version gave 8 macro columns slots of 25.2 um, short of the 27 um that a column
# with its pin edge in a supply stripe pair takes with its channel
PNR_UTIL_frer = 23
# repaired to 0 ps, a register-to-register path of the routed layout missed hold at BC by 6.7 ps
PNR_HOLD_MARGIN_frer = 30

PNR_TOP_buffer = nt_buffer
PNR_PARAMS_buffer = NUM_PORTS=4 POOL_CELLS=4096
# A column whose pin edge lies in a supply stripe pair takes 27 um with its channel, and at 40% the core
# of this version gave 18 columns slots of 23.6 um.
PNR_UTIL_buffer = 34
# as for the statistics
PNR_HOLD_MARGIN_buffer = 30
# Without a bound the tree builder put the registers 401 to 768 ps after the edge at WC, and the hold
# repair stopped at the flow's limit with inputs 561 ps short.
PNR_TREE_SKEW_buffer = 100
# The bounded tree reaches its earliest registers 526 to 539 ps after the edge at WC, and the port
# delays already count 100 ps of a neighbour's tree, so the value is 526 ps less 100 ps.
PNR_NEIGHBOUR_LATENCY_buffer = 426
# as for the statistics
PNR_SETUP_MARGIN_buffer = 70
# the ports take about 100,000 hold buffers, over the flow's limit of 20 % of the cells
PNR_HOLD_BUFFER_PERCENT_buffer = 50
# outputs repaired once more against a neighbour 100 ps later, as for the stream filters and gates
PNR_PORT_HOLD_MARGIN_buffer = 100

# The whole egress block at four ports takes a pool of 4,096 cells, as the buffer does, and 512 descriptors
# a port, the least count at which each queue RAM passes 4,096 bits and so stays in macros as in the
# bridge. Its own tree was not known before its first run, so the port delays follow the neighbour of the
# stream filters and gates, a unit of like size, and the outputs are repaired as there. That run's tree
# reached its registers 508 to 535 ps after the edge at WC. The block is not in PNR_UNITS, which keeps its
# parts, because that run stopped with 277 router violations.
PNR_TOP_egress = nt_egress
PNR_PARAMS_egress = NUM_PORTS=4 GCL_DEPTH=16 POOL_CELLS=4096 DESC_COUNT=512
PNR_UTIL_egress = 35
PNR_NEIGHBOUR_LATENCY_egress = 436
PNR_HOLD_MARGIN_egress = 30
PNR_PORT_HOLD_MARGIN_egress = 100

# egress parts, as nt_egress instantiates them at four ports and 16 gate list entries

# the preemptable channel of port 0: its reader, deferred counts, transmission selection, editor and
# R-TAG stage with the paths between them
PNR_TOP_egress_channel = nt_egress_channel
PNR_PARAMS_egress_channel = NUM_PORTS=4 CHANNEL=1 BANK_INDEX_W=1
PNR_UTIL_egress_channel = 40

# Port 0's destination: its class queue, gate control list, transmission selection and credit-based shaper
# with the paths between them. At 30% the core of the class queue alone gave 14 macro columns slots of
# 23.4 um, short of the 27 um that a column with its pin edge in a supply stripe pair takes with its channel.
PNR_TOP_egress_dest = nt_egress_dest
PNR_PARAMS_egress_dest = GCL_DEPTH=16
PNR_UTIL_egress_dest = 22
# Without a bound the tree builder put every register of the class queue about 800 ps after the edge at WC,
# 250 to 400 ps behind the macros, and the read row select then reached pop_desc late.
PNR_TREE_SKEW_egress_dest = 50
# The class queue's unbounded tree had its earliest sinks at 407 ps at WC, less 100 ps, as for the buffer.
# The destination keeps that value, although its own bounded tree reaches its registers 468 to 487 ps after
# the edge (README, section Port delays).
PNR_NEIGHBOUR_LATENCY_egress_dest = 307
# The outputs are repaired once more, as for the stream filters and gates, but against a neighbour only
# 50 ps later, because a repair at 100 ps after the tree left pop_desc and the paths from input to output
# of the class queue with no setup slack.
PNR_PORT_HOLD_MARGIN_egress_dest = 50

PNR_TOP_egress_deferarb = nt_egress_defer_arb
PNR_PARAMS_egress_deferarb = NUM_READERS=9
PNR_UTIL_egress_deferarb = 40

PNR_TOP_egress_schedregs = nt_sched_regs
PNR_PARAMS_egress_schedregs = NUM_PORTS=4 GCL_DEPTH=16
PNR_UTIL_egress_schedregs = 40

PNR_TOP_egress_remark = nt_egress_remark_regs
PNR_PARAMS_egress_remark = NUM_PORTS=4
PNR_UTIL_egress_remark = 40

PNR_TOP_egress_arb = nt_egress_bank_arb
PNR_PARAMS_egress_arb = NUM_READERS=9 KEY_W=8 SERVED_W=4
PNR_UTIL_egress_arb = 40

PNR_TOP_egress_count = nt_egress_read_count
PNR_PARAMS_egress_count = CELLS_PER_BANK=32768
# at 30% the core of this version gave 20 macro columns slots of 24.5 um, short of the 27 um that a column
# with its pin edge in a supply stripe pair takes with its channel
PNR_UTIL_egress_count = 24
# Without a bound the tree builder put every register 885 to 904 ps after the edge at WC, behind the
# macros, and the hold repair padded the inputs by about that depth.
PNR_TREE_SKEW_egress_count = 25
# the unbounded tree's earliest sinks at 481 ps at WC, less 100 ps, as for the buffer
PNR_NEIGHBOUR_LATENCY_egress_count = 381
# outputs repaired once more against a neighbour 100 ps later, as for the stream filters and gates
PNR_PORT_HOLD_MARGIN_egress_count = 100

PNR_TOP_regs = nt_regs
PNR_PARAMS_regs = NUM_PORTS=4 STREAM_TABLE_SIZE=1024 METER_COUNT=256 FRER_HISTORY=2 GCL_DEPTH=16
PNR_UTIL_regs = 10

PNR_TOP_stats = nt_stats
PNR_PARAMS_stats = NUM_PORTS=4 METER_COUNT=256
# At 30% the core of this version held 17 macro columns of 11 only without their pin edges in the supply
# stripe pairs, which put a column 27 um after the one before, so the core is larger and takes 15 columns.
PNR_UTIL_stats = 27
# Hold is repaired to 30 ps, because the routed wires left a macro's read data 13 ps short of hold at WC
# after a repair to 0 ps.
PNR_HOLD_MARGIN_stats = 30
# Without a bound the tree builder put the registers 434 to 757 ps after the edge at WC, the macros near
# the early end, and the hold repair padded the input events to the late end ahead of the counters.
PNR_TREE_SKEW_stats = 100
# the bounded tree's earliest registers about 530 ps after the edge at WC, less 100 ps
PNR_NEIGHBOUR_LATENCY_stats = 436
# Setup is repaired to 70 ps, because the routed tree reaches the input registers sooner than its
# estimate, which took about 50 ps from the paths of the events once routed.
PNR_SETUP_MARGIN_stats = 70
# The hold repair after the tree stopped at the flow's limit of 20 % of the cells and left -318 ps. With
# an own limit the run stops instead of going on with hold unrepaired.
PNR_HOLD_BUFFER_PERCENT_stats = 40

include $(dir $(lastword $(MAKEFILE_LIST)))bodies.mk
