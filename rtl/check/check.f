rtl/check/nt_common_bind.sv
rtl/check/nt_fifo_check.sv
rtl/check/nt_reg_bus_ack_check.sv
rtl/check/nt_reg_bus_bind.sv
rtl/check/nt_classify_arb_check.sv
rtl/check/nt_classify_fdb_check.sv
rtl/check/nt_classify_check.sv
rtl/check/nt_classify_bind.sv
rtl/check/nt_stream_id_check.sv
rtl/check/nt_stream_id_bind.sv
rtl/check/nt_frer_check.sv
rtl/check/nt_frer_cmd_check.sv
rtl/check/nt_frer_bind.sv
rtl/check/nt_frer_scan_check.sv
rtl/check/nt_frer_scan_bind.sv
rtl/check/nt_regs_check.sv
rtl/check/nt_regs_txts_check.sv
rtl/check/nt_regs_bind.sv
rtl/check/nt_stats_check.sv
rtl/check/nt_stats_family_check.sv
rtl/check/nt_stats_bind.sv
rtl/check/nt_meter_check.sv
rtl/check/nt_meter_bind.sv
rtl/check/nt_buf_check.sv
rtl/check/nt_buf_bank_check.sv
rtl/check/nt_buf_write_check.sv
rtl/check/nt_buf_line_check.sv
rtl/check/nt_buf_free_check.sv
rtl/check/nt_buf_admit_check.sv
rtl/check/nt_buf_headroom_check.sv
rtl/check/nt_buf_bind.sv
rtl/check/nt_ingress_capture_check.sv
rtl/check/nt_ingress_parser_check.sv
rtl/check/nt_ingress_check.sv
rtl/check/nt_ingress_bind.sv
rtl/check/nt_ingress_capture_bind.sv
rtl/check/nt_ingress_arrival_check.sv
rtl/check/nt_ingress_arrival_bind.sv
rtl/check/nt_host_check.sv
rtl/check/nt_host_bind.sv
rtl/check/nt_egress_check.sv
rtl/check/nt_egress_queue_check.sv
rtl/check/nt_egress_read_check.sv
rtl/check/nt_egress_count_check.sv
rtl/check/nt_egress_reader_check.sv
rtl/check/nt_egress_return_check.sv
rtl/check/nt_egress_defer_check.sv
rtl/check/nt_egress_defer_arb_check.sv
rtl/check/nt_egress_bind.sv
rtl/check/nt_sched_check.sv
rtl/check/nt_gate_check.sv
rtl/check/nt_sched_pick_check.sv
rtl/check/nt_sched_wait_check.sv
rtl/check/nt_sched_bind.sv
rtl/check/nt_mac_rx_check.sv
rtl/check/nt_mac_tx_check.sv
rtl/check/nt_mac_port_check.sv
rtl/check/nt_mac_bind.sv
rtl/check/nt_time_check.sv
rtl/check/nt_time_bind.sv
rtl/check/nt_mm_tx_check.sv
rtl/check/nt_mm_rx_check.sv
rtl/check/nt_mm_bind.sv
rtl/check/nt_stream_gate_check.sv
rtl/check/nt_stream_filter_check.sv
rtl/check/nt_filter_gate_bind.sv
rtl/check/nt_tc_patch_check.sv
rtl/check/nt_tc_bind.sv
rtl/check/nt_cover_bridge.sv
rtl/check/nt_cover_meter.sv
rtl/check/nt_cover_stream_id.sv
rtl/check/nt_cover_frer.sv
rtl/check/nt_cover_port.sv
rtl/check/nt_cover_egress.sv
rtl/check/nt_cover_sched.sv
rtl/check/nt_cover_cbs.sv
rtl/check/nt_cover_bind.sv
rtl/check/nt_reset_stage_check.sv
rtl/check/nt_top_bind.sv
