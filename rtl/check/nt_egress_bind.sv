module nt_egress_bind;

  bind nt_egress nt_egress_check #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_PORTS   (NUM_PORTS)
  ) egress_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_valid    (tx_valid),
      .tx_ready    (tx.ready),
      .tx_start_ok (tx.start_ok),
      .tx_data     (tx_data),
      .tx_keep     (tx_keep),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_err      (tx.err),
      .tx_meta     (tx_meta),
      .credit_valid(credit_valid),
      .credit_port (credit_port),
      .credit_cells(credit_cells),
      .enq_valid   (enq.valid),
      .enq_dest    (enq.dest),
      .desc_avail  (desc_avail)
  );

  bind nt_egress_queue nt_egress_queue_check #(
      .DESC_COUNT(DESC_COUNT)
  ) queue_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .alloc_ok     (alloc_ok),
      .alloc_index  (alloc_index),
      .enq_class    (enq_class),
      .pop_valid    (pop_valid),
      .pop_class    (pop_class),
      .pop_index    (pop_index),
      .pop_taken    (pop_taken),
      .pending_class(pending_class),
      .class_ready  (class_ready),
      .release_valid(release_valid),
      .release_index(release_index),
      .free_count   (free_count),
      .return_apply (return_apply),
      .return_frames(return_frames),
      .return_class (return_class),
      .return_index (return_index),
      .start_valid  (start_valid),
      .start_held   (start_held),
      .start_release(start_release)
  );

  bind nt_egress_bank_arb nt_egress_read_check #(
      .NUM_READERS(NUM_READERS),
      .KEY_W      (KEY_W)
  ) read_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_cell  (req_cell),
      .req_key   (req_key),
      .grant     (grant),
      .enable    (enable),
      .req_discard(req_discard),
      .hold_discard(hold_discard),
      .bank_valid(bank_valid),
      .bank_cell (bank_cell)
  );

  bind nt_egress_read_count nt_egress_count_check #(
      .CELLS_PER_BANK(CELLS_PER_BANK)
  ) count_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_valid   (read_valid),
      .clear_done   (clear_done),
      .update_valid (update_valid),
      .count_after  (count_after),
      .stage1_copies(stage1_copies),
      .stage1_served(stage1_served),
      .read_cell    (read_cell),
      .read_copies  (read_copies),
      .read_served  (read_served),
      .free_valid   (free_valid),
      .free_cell    (free_cell)
  );

  bind nt_egress_reader nt_egress_reader_check #(
      .NUM_BANKS  (NUM_BANKS),
      .SEQ_W      (SEQ_W),
      .NEXT_CELL_W (FRAME_CELLS_W + 1),
      .KEY_W       (KEY_W),
      .WORD_INDEX_W(WORD_INDEX_W)
  ) reader_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant         (grant),
      .in_flight     (in_flight),
      .in_flight_link(in_flight_link),
      .rsp_hit       (rsp_hit),
      .load          (new_frame && !drop),
      .replace       (new_frame && drop),
      .load_discard  (load_discard),
      .reads_granted (reads_granted),
      .head_cells    (frame_entry[0].desc.frame.cells),
      .read_active   (read_active),
      .reads_left    (reads_left),
      .frame_count   (frame_count),
      .frame_done    (frame_done),
      .read_base     (read_base),
      .oldest        (oldest),
      .next_cell     (next_cell),
      .read_distance (read_distance),
      .start_distance(start_distance),
      .req_key       (req_key),
      .words_ahead   (words_ahead),
      .read_words    (read_words),
      .start_words_ahead(start_words_ahead),
      .ahead_short   (ahead_short),
      .head_length   (frame_length[4:0]),
      .in_frame      (in_frame),
      .held          (held),
      .read_discard  (read_discard),
      .want_frame    (want_frame),
      .word_index    (word_index),
      .head_pop      (head_pop),
      .head_base     (frame_entry[0].base)
  );

  bind nt_egress_reader nt_egress_return_check #(
      .NUM_BANKS(NUM_BANKS),
      .SEQ_W    (SEQ_W)
  ) return_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (load),
      .load_discard   (load_discard),
      .discarding     (discarding),
      .withdrawing    (withdrawing),
      .spec           (spec),
      .drop           (drop),
      .new_frame      (new_frame),
      .return_valid   (return_valid),
      .return_frames  (return_frames),
      .frame_done     (frame_done),
      .head_on_wire   (head_on_wire),
      .frame_count    (frame_count),
      .read_discard   (read_discard),
      .read_counts    (read_counts),
      .read_is_head   (read_is_head),
      .grant          (grant),
      .in_flight_stale(in_flight_stale),
      .rsp_arrive     (rsp_arrive),
      .defer_push     (defer_push),
      .released       (released),
      .mac_start      (mac_start),
      .credit_held    (credit_held),
      .finish_credit  (finish_credit),
      .start_credit   (start_credit)
  );

  bind nt_egress_defer_arb nt_egress_defer_arb_check #(
      .NUM_READERS(NUM_READERS)
  ) defer_arb_check (
      .clk   (clk),
      .rst_n (rst_n),
      .slot       (slot),
      .asking     (asking),
      .grant      (grant),
      .head_cell  (head_cell),
      .count_valid(count_valid),
      .count_cell (count_cell)
  );

  bind nt_egress_defer nt_egress_defer_check #(
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) defer_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .take      (take),
      .head_valid(head_valid),
      .count     (count)
  );

endmodule
