module nt_mac_bind;

  bind nt_mac_rx nt_mac_rx_check rx_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (rx.valid),
      .keep      (rx.keep),
      .sop       (rx.sop),
      .eop       (rx.eop),
      .err       (rx.status.err),
      .frame_end (dec_end && !merge_rx),
      .frame_cut (dec_cut && !merge_rx),
      .frame_drop(abort_disable),
      .merging   (merge_rx),
      .ts        (rx.ts),
      .elapsed   (rx.elapsed)
  );

  bind nt_mac_tx nt_mac_tx_check tx_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid        (tx.valid),
      .ready        (tx.ready),
      .data         (tx.data),
      .keep         (tx.keep),
      .sop          (tx.sop),
      .eop          (tx.eop),
      .err          (tx.err),
      .start_ok     (tx.start_ok),
      .line_lane0   ({line_txc[0], line_txd[7:0]}),
      .line_lane4   ({line_txc[4], line_txd[39:32]}),
      .on_line      (on_line),
      .hold         (hold),
      .start_request(start_request),
      .busy         (busy)
  );

  bind nt_port nt_mac_port_check port_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .express_on_line (express_on_line),
      .preempt_on_line (preempt_on_line),
      .express_busy    (express_busy),
      .preempt_busy    (preempt_busy),
      .express_ts_valid(express_ts_valid),
      .preempt_ts_valid(preempt_ts_valid),
      .express_rx_inc  (express_rx_cnt_ev.inc),
      .preempt_rx_inc  (preempt_rx_cnt_ev.inc),
      .express_tx_inc  (express_tx_cnt_ev.inc),
      .preempt_tx_inc  (preempt_tx_cnt_ev.inc),
      .gmii_txd        (gmii_txd),
      .gmii_txc        (gmii_txc)
  );

endmodule
