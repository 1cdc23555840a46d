module nt_ingress_bind;

  bind nt_ingress nt_ingress_check #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .QUEUE_DEPTH (REQ_QUEUE_DEPTH)
  ) ingress_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_valid     (rx.valid),
      .rx_sop       (rx.sop),
      .rx_eop       (rx.eop),
      .rx_keep      (rx.keep),
      .rx_status    (rx.status),
      .wr_done_valid(wr_done.valid),
      .req_valid    (req.valid),
      .req_ready    (req.ready),
      .req          (req.req),
      .queue_push   (queue_push),
      .queue_full   (queue_full),
      .queue_count  (queue_count),
      .cycle_count  (cycle_count)
  );

endmodule
