module nt_regs_bind;

  bind nt_regs nt_regs_check #(
      .IRQ_W(nt_regs_pkg::IRQ_W)
  ) u_regs_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .awvalid      (axil.awvalid),
      .awready      (axil.awready),
      .awaddr       (axil.awaddr),
      .awprot       (axil.awprot),
      .wvalid       (axil.wvalid),
      .wready       (axil.wready),
      .wdata        (axil.wdata),
      .wstrb        (axil.wstrb),
      .bvalid       (axil.bvalid),
      .bready       (axil.bready),
      .bresp        (axil.bresp),
      .arvalid      (axil.arvalid),
      .arready      (axil.arready),
      .araddr       (axil.araddr),
      .arprot       (axil.arprot),
      .rvalid       (axil.rvalid),
      .rready       (axil.rready),
      .rdata        (axil.rdata),
      .rresp        (axil.rresp),
      .init_done    (init_done_q),
      .tbl_req_valid(tbl.req_valid),
      .tbl_req_ready(tbl.req_ready),
      .tbl_req_table(tbl.req_table),
      .tbl_req_op   (tbl.req_op),
      .tbl_req_index(tbl.req_index),
      .tbl_req_data (tbl.req_data),
      .tbl_rsp_valid(tbl.rsp_valid),
      .cnt_req_valid(cnt_rd.req_valid),
      .cnt_req_ready(cnt_rd.req_ready),
      .cnt_req_index(cnt_rd.req_index),
      .cnt_rsp_valid(cnt_rd.rsp_valid),
      .irq_status   (irq_status),
      .irq_enable   (irq_enable),
      .irq          (irq)
  );

  bind nt_regs_txts nt_regs_txts_check #(
      .DEPTH(nt_regs_pkg::TXTS_DEPTH)
  ) u_txts_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .pop         (pop),
      .head_valid  (head_valid),
      .count       (count),
      .num_accepted(num_accepted),
      .stored      (stored),
      .lost        (lost)
  );

endmodule
