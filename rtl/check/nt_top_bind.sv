module nt_top_bind;

  bind nt_bridge nt_reset_stage_check #(
      .UNITS(11 + 2 * NUM_PORTS)
  ) u_reset_stage_check (
      .clk(clk),
      .rst_n(rst_n),
      .unit_rst_n({
        regs_rst_n,
        stats_rst_n,
        time_base_rst_n,
        host_time_rst_n,
        egress_time_rst_n,
        mm_rst_n,
        host_port_rst_n,
        ingress_rst_n,
        classify_rst_n,
        buffer_rst_n,
        egress_rst_n,
        port_rst_n,
        port_time_rst_n
      })
  );

endmodule
