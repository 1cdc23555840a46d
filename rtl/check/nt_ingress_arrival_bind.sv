module nt_ingress_arrival_bind;

  bind nt_ingress nt_ingress_arrival_check #(
      .NUM_PORTS(NUM_PORTS)
  ) ingress_arrival_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .queue_push(queue_push)
  );

endmodule
