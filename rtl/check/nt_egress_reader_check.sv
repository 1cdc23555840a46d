module nt_egress_reader_check
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int SEQ_W = 8,
    parameter int NEXT_CELL_W = 8,
    parameter int KEY_W = 8,
    parameter int WORD_INDEX_W = 9
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [  NUM_BANKS-1:0]            grant,
    input logic [  NUM_BANKS-1:0]            in_flight,
    input logic [  NUM_BANKS-1:0]            in_flight_link,
    input logic [  NUM_BANKS-1:0]            rsp_hit,
    input logic                              load,
    input logic                              replace,
    input logic                              load_discard,
    input logic                              reads_granted,
    input logic [FRAME_CELLS_W-1:0]          head_cells,
    input logic                              read_active,
    input logic                              reads_left,
    input logic [            1:0]            frame_count,
    input logic                              frame_done,
    input logic [      SEQ_W-1:0]            read_base,
    input logic [      SEQ_W-1:0]            oldest,
    input logic [NEXT_CELL_W-1:0]            next_cell    [NUM_BANKS],
    input logic [      SEQ_W-1:0]            read_distance[NUM_BANKS],
    input logic [      SEQ_W-1:0]            start_distance,
    input logic [  NUM_BANKS-1:0][KEY_W-1:0] req_key,
    input logic [  NUM_BANKS-1:0][      4:0] words_ahead,
    input logic [            4:0]            read_words   [NUM_BANKS],
    input logic [            4:0]            start_words_ahead,
    input logic [            1:0]            ahead_short,
    input logic [            4:0]            head_length,
    input logic                              in_frame,
    input logic                              held,
    input logic                              read_discard,
    input logic                              want_frame,
    input logic [ WORD_INDEX_W-1:0]            word_index,
    input logic                              head_pop,
    input logic [      SEQ_W-1:0]            head_base
);

  // a grant 4 cycles ahead of a cell's first word lands it in time
  localparam int MIN_WORDS_AHEAD = 4;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [SEQ_W-1:0] distance;

    assign distance = read_base + next_cell[b] - oldest;

    distance_kept :
    assert property (@(posedge clk) disable iff (!rst_n) read_active |-> read_distance[b] == distance)
    else $error("bank %0d distance register differs from its cell", b);

    // The bank wait bound: an urgent read of the head frame is never granted late, from the cycle
    // its sop beat is loaded. The words are counted from the editor's word index to the beat in
    // which the editor first needs the cell, which for a popped tag is one beat before its first
    // word.
    logic [SEQ_W+1:0] needed_ahead;
    logic             head_reads;

    assign needed_ahead = {read_base + next_cell[b] - head_base, 2'b00}
        - (SEQ_W + 2)'(in_frame ? word_index : '0) - (SEQ_W + 2)'(head_pop);
    assign head_reads = read_active && !read_discard && frame_count != 2'd0 && read_base == head_base;

    urgent_read_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[b] && req_key[b][KEY_W-1:KEY_W-2] == 2'b01 && head_reads
        |-> needed_ahead >= (SEQ_W + 2)'(MIN_WORDS_AHEAD))
    else $error("bank %0d urgent read granted %0d words ahead", b, needed_ahead);

    // the rank of the head frame counts the same words
    demand_ranked :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_reads && distance < SEQ_W'(8) |-> words_ahead[b] == needed_ahead[4:0])
    else $error("bank %0d ranked %0d words ahead, needed %0d", b, words_ahead[b], needed_ahead);

    words_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_active |-> read_words[b] == {read_distance[b][2:0], 2'b00} - {3'b000, ahead_short})
    else $error("bank %0d words register differs from its distance", b);

    // a second read only in the cycle the first one returns
    one_read_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) grant[b] |-> !in_flight[b] || rsp_hit[b])
    else $error("second read in flight on bank %0d", b);

    response_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_hit[b] |-> in_flight[b])
    else $error("response on bank %0d with no read in flight", b);
  end

  // Transmit gap: a reader left with only the frame on the wire asks for its next frame at least
  // GAP_LEAD cycles before that frame's eop beat is loaded, so a frame queued by then is handed
  // over, read and offered by the MAC's earliest start with one cycle to spare, also when its
  // R-TAG is stripped. A frame of fewer than MIN_BEATS beats is padded by the MAC, which moves
  // the earliest start by the missing beats. It holds while the MAC takes every beat and no
  // discard walk is loaded after the frame's reads.
  localparam int GAP_LEAD = 6;
  localparam int MIN_BEATS = 8;
  localparam int AGE_W = 4;

  logic             gap_clean;
  logic [AGE_W-1:0] want_cycles;
  logic [AGE_W-1:0] frame_age;
  logic [AGE_W-1:0] gap_lead;

  always_ff @(posedge clk) begin
    if (!rst_n || !want_frame) begin
      want_cycles <= '0;
    end else if (want_cycles != '1) begin
      want_cycles <= want_cycles + 1'b1;
    end
  end

  // beats loaded after the sop beat, less one, at the eop beat
  always_ff @(posedge clk) begin
    if (!rst_n || !in_frame) begin
      frame_age <= '0;
    end else if (frame_age != '1) begin
      frame_age <= frame_age + 1'b1;
    end
  end

  assign gap_lead = frame_age >= AGE_W'(MIN_BEATS - 2) ? AGE_W'(GAP_LEAD)
      : AGE_W'(GAP_LEAD) - (AGE_W'(MIN_BEATS - 2) - frame_age);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_clean <= 1'b0;
    end else if (!in_frame) begin
      gap_clean <= read_base == head_base && !read_discard && !load;
    end else if (held || load) begin
      gap_clean <= 1'b0;
    end
  end

  // In the four-port build the last cell of a frame of three cells is urgent only from the sop,
  // with 8 words ahead, and that frame is held to the lead that meets the MAC's earliest start
  // for a frame that keeps its R-TAG, SHORT_GAP_LEAD.
  localparam int SHORT_GAP_LEAD = 4;

  logic [AGE_W-1:0] read_lead;

  assign read_lead = (NUM_BANKS == 2 && head_cells == FRAME_CELLS_W'(NUM_BANKS + 1))
      ? AGE_W'(SHORT_GAP_LEAD) : gap_lead;

  next_frame_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && in_frame && frame_count == 2'd1 && gap_clean && !held
      |-> want_cycles >= read_lead)
  else $error("next frame asked for %0d cycles before the eop, %0d needed", want_cycles, read_lead);

  // the same lead counted from the cycle after the frame's last grant, whether or not the next
  // frame was handed over since
  logic             read_gap_clean;
  logic [AGE_W-1:0] read_age;
  logic [AGE_W-1:0] prev_read_age;
  logic             read_age_valid;
  logic             prev_age_valid;
  logic [AGE_W-1:0] head_read_age;
  logic             head_age_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_age_valid <= 1'b0;
      prev_age_valid <= 1'b0;
      read_age <= '0;
      prev_read_age <= '0;
    end else begin
      // a frame read ahead and replaced leaves the head frame's age where it was
      if (replace) begin
        read_age_valid <= 1'b0;
        if (prev_read_age != '1) begin
          prev_read_age <= prev_read_age + 1'b1;
        end
      end else if (load) begin
        read_age_valid <= 1'b0;
        prev_age_valid <= read_age_valid;
        prev_read_age  <= read_age == '1 ? read_age : read_age + 1'b1;
      end else begin
        if (reads_granted) begin
          read_age_valid <= 1'b1;
          read_age <= AGE_W'(1);
        end else if (read_age != '1) begin
          read_age <= read_age + 1'b1;
        end
        if (prev_read_age != '1) begin
          prev_read_age <= prev_read_age + 1'b1;
        end
      end
    end
  end

  // a discard walk loaded after the head frame's reads hides their age
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_gap_clean <= 1'b0;
    end else if (!in_frame) begin
      read_gap_clean <= read_base == head_base && !read_discard && !load;
    end else if (held || (load && load_discard)) begin
      read_gap_clean <= 1'b0;
    end
  end

  assign head_age_valid = read_base == head_base ? read_age_valid : prev_age_valid;
  assign head_read_age = read_base == head_base ? read_age : prev_read_age;
  last_read_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && in_frame && read_gap_clean && !held
      |-> head_age_valid && head_read_age >= read_lead)
  else $error("last read granted %0d cycles before the eop, %0d needed", head_read_age, read_lead);

  start_distance_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_active |-> start_distance == read_base - oldest)
  else $error("first cell distance register differs from the frame's first cell");

  start_words_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_active |-> start_words_ahead == {start_distance[2:0], 2'b00} - {3'b000, ahead_short})
  else $error("first cell words register differs from its distance");

  // the next frame's reads count the words the last cell of the frame on the wire lacks
  logic [4:0] head_tail;
  logic [1:0] head_missing;

  assign head_tail = head_length - 5'd1;
  assign head_missing = 2'd3 - 2'(head_tail >> 3);

  ahead_short_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_active && !read_discard
      |-> ahead_short == (read_base != head_base ? head_missing : 2'd0))
  else $error("missing words of the head frame's last cell not applied to the next frame");

  // every read of the earlier frame is granted, and none still in flight names a further cell
  load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> !(read_active && reads_left) && (in_flight & in_flight_link) == '0)
  else $error("frame handed to a busy reader");

  frame_list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) frame_count <= 2'd2);

  done_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> frame_count != '0);

endmodule
