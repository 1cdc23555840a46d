module nt_parser_capture
  import nt_pkg::*;
#(
    parameter int OFFSET_W = LEN_W + 1,
    localparam int BEAT_W = OFFSET_W - 3,
    localparam int WINDOW_BYTES = 2 * WORD_BYTES,
    localparam int PADDED_BYTES = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         arm,
    input  logic [    OFFSET_W-1:0]      arm_offset,
    input  logic [    OFFSET_W-1:0]      arm_last,
    input  logic                         cancel,
    input  logic                         step,
    input  logic [      BEAT_W-1:0]      beat,
    input  logic [WINDOW_BYTES-1:0][7:0] window,
    input  logic [  WORD_BYTES-1:0]      keep,
    output logic                         armed,
    output logic                         hit,
    output logic [  WORD_BYTES-1:0][7:0] field
);

  logic [      BEAT_W-1:0]      first_beat;
  logic [      BEAT_W-1:0]      last_beat;
  logic [             2:0]      first_lane;
  logic [             2:0]      last_lane;
  logic                         armed_next;
  logic [             3:0]      window_pos;
  logic [PADDED_BYTES-1:0][7:0] padded_window;

  // every field is armed before its last byte arrives, so it is taken in the beat holding that
  // byte, and the window adds the previous beat for a field that started there
  assign hit = armed && step && last_beat == beat && keep[last_lane];
  assign window_pos = {first_beat == beat, first_lane};

  // padded to a power of two so that no byte select runs off the end
  assign padded_window = {{(PADDED_BYTES - WINDOW_BYTES) {8'h00}}, window};

  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      field[i] = padded_window[5'(window_pos)+5'(i)];
    end
  end

  assign armed_next = arm || (armed && !hit && !cancel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else begin
      armed <= armed_next && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      first_beat <= arm_offset[OFFSET_W-1:3];
      first_lane <= arm_offset[2:0];
      last_beat  <= arm_last[OFFSET_W-1:3];
      last_lane  <= arm_last[2:0];
    end
  end

endmodule
