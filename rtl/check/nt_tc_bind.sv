module nt_tc_bind;

  bind nt_tc_patch nt_tc_patch_check patch_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in.valid),
      .in_ready     (in.ready),
      .in_data      (in.data),
      .in_keep      (in.keep),
      .in_sop       (in.sop),
      .in_eop       (in.eop),
      .in_err       (in.err),
      .in_event     (in.meta.edit.ptp_event),
      .in_no_edit   (in.meta.edit.no_edit),
      .in_ptp_offset(in.meta.edit.ptp_offset),
      .in_length    (in.meta.length),
      .out_valid    (out.valid),
      .out_ready    (out.ready),
      .out_data     (out.data),
      .out_keep     (out.keep),
      .out_sop      (out.sop),
      .out_eop      (out.eop),
      .out_err      (out.err),
      .mac_start    (mac_start),
      .hold_valid   (hold_valid),
      .plan_active  (correct || zero_checksum || use_trailer),
      .no_update    (no_update)
  );

endmodule
