module nt_sched_bind;

  bind nt_sched_cbs nt_sched_check cbs_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .credit   (credit),
      .credit_ok(credit_ok)
  );

  bind nt_gate_list nt_gate_check gate_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .fire          (fire),
      .fire_restart  (fire_restart),
      .pass_done     (pass_done),
      .pass_active   (pass_active),
      .engine_busy   (engine_busy),
      .restart_busy  (restart_busy),
      .gcl_write     (gcl_write),
      .admin_clearing(admin_clearing),
      .running       (running),
      .hold          (hold),
      .gate_open     (gate_open),
      .fetch_data    (fetch_data),
      .fetch_late    (fetch_late),
      .take_entry    (take_entry)
  );

  bind nt_egress_dest nt_sched_wait_check #(
      .ENABLE(DEST != nt_pkg::HOST_PORT)
  ) wait_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_enable     (tx_enable),
      .link_fault    (link_fault),
      .preempt_active(preempt_state.active),
      .add_frag_size (preempt_state.add_frag_size),
      .gate_hold     (gate.hold),
      .gate_enable   (gate.admin.enable),
      .load          (express.load),
      .load_discard  (express.discard),
      .held          (express.held),
      .start_valid   (express.start_valid),
      .return_valid  (express.return_valid)
  );

  bind nt_sched nt_sched_pick_check pick_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .class_ready   (class_ready),
      .class_eligible(class_eligible)
  );

endmodule
