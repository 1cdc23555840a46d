# Units laid out one at a time: top module, parameters, core utilization in percent and, where set, the
# hold repair margin and the neighbours' clock latency for the port delays, both in ps. Units that are
# mostly RAM macros get a lower utilization, because the macros' pins sit close together on one edge and
# need routing room in front of it, and the register file's 6,357 ports and the ingress's 17,937 need the
# die's edge.
PNR_UNITS = time port host ingress vlan fdb streamid filter meter frer buffer egress regs stats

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

PNR_TOP_vlan = nt_vlan
PNR_PARAMS_vlan = NUM_PORTS=4
PNR_UTIL_vlan = 20

PNR_TOP_fdb = nt_fdb
PNR_PARAMS_fdb =
PNR_UTIL_fdb = 25

PNR_TOP_streamid = nt_stream_id
PNR_PARAMS_streamid = NUM_PORTS=4 STREAM_TABLE_SIZE=1024
PNR_UTIL_streamid = 20

PNR_TOP_filter = nt_filter_gate
PNR_PARAMS_filter = METER_COUNT=256 GCL_DEPTH=16
PNR_UTIL_filter = 30

PNR_TOP_meter = nt_meter
PNR_PARAMS_meter = METER_COUNT=256
PNR_UTIL_meter = 40

PNR_TOP_frer = nt_frer
PNR_PARAMS_frer = FRER_HISTORY=2
PNR_UTIL_frer = 30

PNR_TOP_buffer = nt_buffer
PNR_PARAMS_buffer = NUM_PORTS=4 POOL_CELLS=4096
PNR_UTIL_buffer = 40
# as for the statistics, whose clock tree over 179 macros had 266 ps of skew
PNR_HOLD_MARGIN_buffer = 30
# The buffer's own tree reaches its earliest registers 352 to 382 ps after the edge at the slow corner,
# and the port delays already count 100 ps of a neighbour's tree, so the value is 352 ps less 100 ps.
PNR_NEIGHBOUR_LATENCY_buffer = 252

PNR_TOP_egress = nt_egress
PNR_PARAMS_egress = NUM_PORTS=4 GCL_DEPTH=16
PNR_UTIL_egress = 40

PNR_TOP_regs = nt_regs
PNR_PARAMS_regs = NUM_PORTS=4 STREAM_TABLE_SIZE=1024 METER_COUNT=256 FRER_HISTORY=2 GCL_DEPTH=16
PNR_UTIL_regs = 10

PNR_TOP_stats = nt_stats
PNR_PARAMS_stats = NUM_PORTS=4 METER_COUNT=256
PNR_UTIL_stats = 30
# Hold is repaired to 30 ps, because the clock tree over 179 macros has 266 ps of skew and the routed
# wires left a macro's read data 13 ps short of hold at WC after a repair to 0 ps.
PNR_HOLD_MARGIN_stats = 30
