module nt_frer_bind;

  bind nt_frer_recovery nt_frer_check #(
      .STATE_W(STATE_W)
  ) recovery_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame          (s12.op == nt_frer_pkg::FRER_OP_FRAME),
      .enable         (commit_enable),
      .has_seq        (s12.has_seq),
      .index          (s12.index),
      .seq            (s12.seq),
      .take_any       (cur.take_any),
      .match          (s12_cfg.match),
      .rogue          (delta.rogue),
      .nonpos         (delta.nonpos),
      .zero           (delta.zero),
      .seen           (seen),
      .pass           (commit_pass),
      .next_seen_back (next_state.history[delta.back]),
      .next_seen_first(next_state.history[0]),
      .next_take_any  (next_state.take_any),
      .next_recov     (next_state.recov),
      .slot           (s12.op != nt_frer_pkg::FRER_OP_NONE && !clearing),
      .slot_state     (cur),
      .write_enable   (state_write),
      .write_index    (state_write_index),
      .write_data     (state_write_data)
  );

  bind nt_frer nt_frer_cmd_check cmd_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .command          (my_cmd),
      .rsp_valid        (rsp_valid),
      .clear_done       (clear_done),
      .maint_slot       (maint_slot),
      .scan             (scan),
      .in_valid         (in_valid),
      .individual_update(individual_ev.valid)
  );

endmodule
