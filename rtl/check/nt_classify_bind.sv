module nt_classify_bind;

  bind nt_ingress_arb nt_classify_arb_check #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) arb_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (valid),
      .pick       (pick),
      .arrival    (arrival),
      .cycle_count(cycle_count)
  );

  bind nt_fdb nt_classify_fdb_check fdb_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clearing  (clearing),
      .write     (ram_write),
      .write_data(ram_write_data)
  );

  bind nt_classify nt_classify_check #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) classify_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_ready      (req.ready),
      .verdict_valid  (verdict.valid),
      .verdict_channel(verdict.result.channel),
      .verdict_enqueue(verdict.result.enqueue),
      .admit_req_valid(admit.req_valid),
      .admit_req_dest (admit.req_dest),
      .admit_rsp_valid(admit.rsp_valid),
      .admit_rsp_admit(admit.rsp_admit),
      .enq_valid      (enq.valid),
      .enq_dest       (enq.dest),
      .enq_copies     (enq.desc.copies),
      .tbl_req_valid  (tbl.req_valid),
      .tbl_req_ready  (tbl.req_ready),
      .tbl_req_table  (tbl.req_table),
      .tbl_req_op     (tbl.req_op),
      .tbl_req_index  (tbl.req_index),
      .tbl_req_data   (tbl.req_data),
      .tbl_rsp_valid  (tbl.rsp_valid)
  );

endmodule
