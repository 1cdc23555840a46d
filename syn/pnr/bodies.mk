# The own logic of the composite modules, laid out with every child instance taken out (PNR_BOXES, black
# boxes in synthesis) and the child pins that meet it as ports. Their ports are 2,000 to 13,500 bits for
# a few thousand cells, so the die is sized by its edge, as for the classification stages.
PNR_TOP_classify_body = nt_classify
PNR_PARAMS_classify_body = NUM_PORTS=4 STREAM_TABLE_SIZE=1024 METER_COUNT=256 FRER_HISTORY=2 GCL_DEPTH=16
PNR_UTIL_classify_body = 2.5
PNR_BOXES_classify_body = nt_fdb nt_filter_gate nt_frer nt_fwd_decide nt_ingress_arb nt_maint_sched nt_meter \
  nt_pipe_delay nt_stream_id nt_vlan

# The host's destination takes both of its channel links from one interface, which no black box can take,
# so the destinations stay whole modules with their own children as black boxes, and the host's own
# logic is flattened into the body.
PNR_TOP_egress_body = nt_egress
PNR_PARAMS_egress_body = NUM_PORTS=4 GCL_DEPTH=16
PNR_UTIL_egress_body = 1
PNR_BOXES_egress_body = nt_egress_channel nt_egress_bank_arb nt_egress_defer_arb nt_egress_read_count \
  nt_egress_remark_regs nt_sched_regs nt_egress_queue nt_gate_list nt_sched_cbs nt_sched
PNR_KEEP_egress_body = nt_egress_dest

PNR_TOP_bridge_body = nt_bridge
PNR_PARAMS_bridge_body = NUM_PORTS=4 STREAM_TABLE_SIZE=1024 METER_COUNT=256 FRER_HISTORY=2 GCL_DEPTH=16
PNR_UTIL_bridge_body = 3
PNR_BOXES_bridge_body = nt_buffer nt_classify nt_egress nt_host_port nt_ingress nt_port nt_regs nt_stats \
  nt_time_base nt_time_copy
