module nt_frer_check
  import nt_pkg::*;
#(
    parameter int STATE_W = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 frame,
    input logic                 enable,
    input logic                 has_seq,
    input logic [   FRER_W-1:0] index,
    input logic [SEQ_NUM_W-1:0] seq,
    input logic                 take_any,
    input logic                 match,
    input logic                 rogue,
    input logic                 nonpos,
    input logic                 zero,
    input logic                 seen,
    input logic                 pass,
    input logic                 next_seen_back,
    input logic                 next_seen_first,
    input logic                 next_take_any,
    input logic [SEQ_NUM_W-1:0] next_recov,
    input logic                 slot,
    input logic [  STATE_W-1:0] slot_state,
    input logic                 write_enable,
    input logic [   FRER_W-1:0] write_index,
    input logic [  STATE_W-1:0] write_data
);

  logic                 decided;
  logic                 last_pass;
  logic [   FRER_W-1:0] last_index;
  logic [SEQ_NUM_W-1:0] last_seq;

  assign decided = frame && enable && has_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pass <= 1'b0;
    end else if (decided || frame) begin
      last_pass <= decided && pass;
    end
  end

  always_ff @(posedge clk) begin
    if (decided) begin
      last_index <= index;
      last_seq   <= seq;
    end
  end

  // recovery passes each number at most once within its history
  a_vector_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && !take_any && !match && nonpos && pass |-> !rogue && !seen);

  a_match_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && !take_any && match && pass |-> !zero);

  a_passed_is_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && !match && pass |-> !next_take_any &&
      (nonpos && !take_any ? next_seen_back : next_seen_first && next_recov == seq));

  a_back_to_back_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && pass && !take_any && last_pass && last_index == index |-> last_seq != seq);

  // every function's state as last written, beside the ram
  logic [STATE_W-1:0] stored[FRER_COUNT];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      stored[write_index] <= write_data;
    end
  end

  // a slot starts from its function's latest state, whatever the decisions just before it
  a_slot_on_latest :
  assert property (@(posedge clk) disable iff (!rst_n) slot |-> slot_state == stored[index]);

endmodule
