module nt_ingress_capture_check #(
    parameter int BEAT_W = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              armed,
    input logic              step,
    input logic              hit,
    input logic [BEAT_W-1:0] beat,
    input logic [BEAT_W-1:0] first_beat,
    input logic [BEAT_W-1:0] last_beat
);

  // a field is armed before the beat holding its last byte
  armed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) armed && step |-> last_beat >= beat)
  else $error("capture armed behind its last byte: last beat %0d at beat %0d", last_beat, beat);

  first_byte_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit |-> {1'b0, first_beat} + 1'b1 >= {1'b0, beat} && first_beat <= beat)
  else $error("capture hit with its first byte outside the window");

endmodule
