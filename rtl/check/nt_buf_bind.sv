module nt_buf_bind;

  bind nt_buffer nt_buf_check #(
      .NUM_PORTS (NUM_PORTS),
      .POOL_CELLS(POOL_CELLS)
  ) buf_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .eop_valid      (rx.valid[NUM_CHANNELS-1:0] & rx.eop[NUM_CHANNELS-1:0]),
      .done_valid     (wr_done.valid),
      .read_valid     (bank_rd.req_valid),
      .read_cell      (bank_rd.req_cell),
      .rsp_valid      (bank_rd.rsp_valid),
      .credit_valid   (credit.valid),
      .credit_port    (credit.port),
      .verdict_valid  (verdict.valid),
      .verdict_channel(verdict.result.channel),
      .beat_valid     (rx.valid[NUM_CHANNELS-1:0]),
      .beat_sop       (rx.sop[NUM_CHANNELS-1:0]),
      .beat_eop       (rx.eop[NUM_CHANNELS-1:0]),
      .beat_status    (rx.status[NUM_CHANNELS-1:0])
  );

  bind nt_buf_bank nt_buf_bank_check #(
      .NUM_LINES(NUM_LINES)
  ) bank_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid)
  );

  // the write bounds proved by make formal (jobs buf_line-*)
  bind nt_buf_line nt_buf_line_check #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_INPUTS    (NUM_INPUTS),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .WRITE_WAIT_MAX((NUM_BANKS == 2) ? 13 : 16)
  ) line_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .push_valid (push_valid),
      .push_bank  (push_bank),
      .room       (room),
      .queue_push (queue_push),
      .queue_count(queue_count),
      .write_valid(write_valid)
  );

  bind nt_buf_write nt_buf_write_check #(
      .PENDING_DEPTH(PENDING_DEPTH),
      .FRAME_DEPTH  (FRAME_DEPTH)
  ) write_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (beat_valid),
      .beat_sop       (beat_sop),
      .beat_eop       (beat_eop),
      .beat_err       (beat_err),
      .in_frame       (in_frame_q),
      .want           (want),
      .take           (take),
      .nobuf          (nobuf),
      .spares_ok      (spares_ok),
      .pend_ok        (pend_ok),
      .room_ok        (room_ok),
      .cells_next     (cells_next),
      .pend_used      (pend_used),
      .late_valid     (late_valid_q),
      .record_push    (record_push),
      .record_full    (record_full),
      .verdict_valid  (verdict_valid),
      .verdict_full   (verdict_full),
      .record_count   (record_count),
      .verdict_count  (verdict_count),
      .decided        (decided),
      .verdict_head   (verdict_head),
      .record_head    (record_head),
      .ret_valid      (ret_valid),
      .ret_grant      (ret_grant),
      .return_full    (return_full),
      .read_inflight  (read_inflight_q),
      .read_issue     (read_issue),
      .pend_read      (pend_read_q[PEND_PTR_W-1:0]),
      .pend_store     (pend_store),
      .pend_store_addr(pend_store_addr)
  );

  bind nt_buf_free nt_buf_free_check #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_CHANNELS  (NUM_CHANNELS),
      .PREFETCH_DEPTH(PREFETCH_DEPTH),
      .POOL_CELLS    (POOL_CELLS)
  ) free_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .free_valid   (free_valid),
      .free_cell    (free_cell),
      .ret_req      (ret_req),
      .ret_grant    (ret_grant),
      .push         (push),
      .push_cell    (push_cell),
      .pop          (pop),
      .pop_cell     (pop_cell),
      .refill_req   (refill_req),
      .refill_valid (refill_valid),
      .free_count   (free_count),
      .never_next   (never_next_q),
      .ram_count    (ram_count_q),
      .read_inflight(read_inflight_q),
      .ready_full   (ready_full),
      .ready_count  (ready_count),
      .hold_read    (hold_read)
  );

  bind nt_buf_admit nt_buf_admit_check #(
      .NUM_PORTS (NUM_PORTS),
      .POOL_CELLS(POOL_CELLS)
  ) admit_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .headroom_cells(cfg.headroom_cells),
      .total_limit_q (total_limit_q),
      .bank_limit_q  (u_bank.bank_limit_q),
      .req_valid     (req_valid),
      .req_dest      (req_dest),
      .rsp_valid     (rsp_valid),
      .rsp_admit     (rsp_admit),
      .s1_valid      (s1_valid),
      .s1_admit      (s1_admit),
      .s1_cells      (s1_cells),
      .pool_count    (pool_count),
      .freed_q       (freed_q),
      .queue_count   (queue_count),
      .port_count    (port_count),
      .queue_credit  (queue_credit),
      .port_credit   (port_credit),
      .bank_count    (u_bank.bank_count),
      .s1_bank_cells (u_bank.s1_bank_cells),
      .free_valid_q  (u_bank.free_valid_q)
  );

  bind nt_buffer nt_buf_headroom_check #(
      .NUM_PORTS(NUM_PORTS)
  ) headroom_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .headroom_cells(cfg.headroom_cells),
      .refill_req    (refill_req),
      .free_count    (free_count)
  );

endmodule
