module nt_ingress_capture_bind;

  bind nt_parser_capture nt_ingress_capture_check #(
      .BEAT_W(BEAT_W)
  ) capture_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .armed     (armed),
      .step      (step),
      .hit       (hit),
      .beat      (beat),
      .first_beat(first_beat),
      .last_beat (last_beat)
  );

  bind nt_parser nt_ingress_parser_check #(
      .NUM_UNITS(NUM_UNITS)
  ) parser_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (valid),
      .sop       (sop),
      .frame_done(frame_done),
      .unit_hit  (unit_hit),
      .unit_arm  (unit_arm)
  );

endmodule
