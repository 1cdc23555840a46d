module nt_host_bind;

  bind nt_host_port nt_host_check #(
      .RX_DELAY(RX_DELAY)
  ) host_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .rx_valid     (rx.valid),
      .rx_eop       (rx.eop),
      .tx_valid     (tx.valid),
      .tx_ready     (tx.ready),
      .tx_sop       (tx.sop),
      .tx_meta      (tx.meta)
  );

endmodule
