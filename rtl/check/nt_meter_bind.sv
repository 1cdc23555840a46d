module nt_meter_bind;

  bind nt_meter nt_meter_check #(
      .METER_COUNT(METER_COUNT)
  ) u_meter_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_take       (cmd_take),
      .maint_slot     (maint_slot),
      .rsp_valid      (rsp_valid),
      .early_valid    (early_valid),
      .early_index    (early_index),
      .in_valid       (in_valid),
      .in_rec         (in_rec),
      .clear_done     (clear_done),
      .write_enable   (ram_write_enable),
      .write_all_tiles(clearing),
      .write_index    (ram_write_addr),
      .write_data     (ram_write_data),
      .loop_index     (p11_index),
      .loop_state     (old11),
      .loop_cfg       (p11_cfg),
      .loop_busy      (p11_kind != POS_IDLE && p11_kind != POS_BAD && p11_kind != POS_WRITE)
  );

endmodule
