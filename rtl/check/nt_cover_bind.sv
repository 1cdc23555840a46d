module nt_cover_bind;

  bind nt_bridge nt_cover_bridge #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cover_bridge (
      .clk          (clk),
      .rst_n        (classify_rst_n),
      .port_ev      (port_cnt_ev),
      .family_ev    (family_ev),
      .individual_ev(recovery_individual_ev),
      .req_valid    (ingress_req.valid),
      .req_ready    (ingress_req.ready),
      .req          (ingress_req.req),
      .time_set     (time_ctl.set),
      .time_adjust  (time_ctl.adjust),
      .hold_request (hold_request)
  );

  bind nt_meter nt_cover_meter #(
      .INDEX_W($bits(p12_index))
  ) u_cover_meter (
      .clk            (clk),
      .rst_n          (rst_n),
      .take           (p12_take),
      .color          (p12_color),
      .color_aware    (p12_entry.cfg.color_aware),
      .coupling       (p12_entry.cfg.coupling),
      .drop_yellow    (p12_entry.cfg.drop_yellow),
      .mark_red_enable(p12_entry.cfg.mark_red_enable),
      .index          (p12_index),
      .port           (p12_rec.port)
  );

  bind nt_stream_id_lookup nt_cover_stream_id u_cover_stream_id (
      .clk  (clk),
      .rst_n(rst_n),
      .hit  (s4_valid && |s4_match),
      .kind (s4_key.kind)
  );

  bind nt_frer nt_cover_frer u_cover_frer (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid && in_rec.rtag_in && in_rec.stream_hit && in_rec.stream.recovery_valid),
      .function_id(in_rec.stream.recovery),
      .seq        (in_rec.rtag_seq),
      .count_valid(recovery_ev.valid),
      .count_inc  (recovery_ev.inc)
  );

  bind nt_port nt_cover_port u_cover_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .add_frag_size    (add_frag_size),
      .preempt_suspended(preempt_suspended),
      .express_waiting  (express_waiting),
      .fragment_long    (u_preempt_tx.fragment_long),
      .preempt_valid    (tx_preempt.valid),
      .preempt_ready    (tx_preempt.ready),
      .preempt_sop      (tx_preempt.sop),
      .preempt_ptp_event(tx_preempt.meta.edit.ptp_event),
      .preempt_ptp_ipv6 (tx_preempt.meta.edit.ptp_ipv6)
  );

  bind nt_egress nt_cover_egress #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cover_egress (
      .clk       (clk),
      .rst_n     (rst_n),
      .gate_open (gate_open),
      .gate_swap (gate_swap),
      .beat_taken(tx.valid[2*NUM_PORTS-1:0] & tx.ready[2*NUM_PORTS-1:0]),
      .beat_eop  (tx.eop[2*NUM_PORTS-1:0])
  );

  bind nt_sched nt_cover_sched u_cover_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .class_ready   (class_ready),
      .class_eligible(class_eligible),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class)
  );

  bind nt_sched_cbs nt_cover_cbs #(
      .NUM_MACS(NUM_MACS)
  ) u_cover_cbs (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .gate_open (gate_open),
      .active    (active),
      .credit_ok (credit_ok),
      .beat_valid(beat_valid),
      .beat_class(beat_class)
  );

endmodule
