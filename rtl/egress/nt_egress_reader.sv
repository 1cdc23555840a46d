module nt_egress_reader
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int START_CELLS = 3,
    parameter bit PREEMPTABLE = 1'b0,
    parameter int KEY_W = 8,
    parameter int DESC_INDEX_W = DESC_W,
    localparam int SLOT_W = 3,
    localparam int SLOTS = 2 ** SLOT_W,
    localparam int URGENT_CELLS = 5,
    localparam int SEQ_W = 8,
    localparam int WORD_INDEX_W = 9,
    localparam int NB_W = (NUM_BANKS <= 2) ? 1 : $clog2(NUM_BANKS)
) (
    input logic clk,
    input logic rst_n,

    // scheduler
    input  logic    load,
    input  logic    peek,
    input  desc_t   load_desc,
    input  logic    [DESC_INDEX_W-1:0] load_index,
    input  tclass_t load_class,
    input  logic    load_discard,
    input  logic    load_fresh,
    input  logic    discarding,
    input  logic    port_idle,
    output logic    want_frame,
    output logic    want_discard,
    output logic    take_pick,

    // bank reads
    output logic  [NUM_BANKS-1:0]                req_valid,
    output cell_t [NUM_BANKS-1:0]                req_cell,
    output logic  [NUM_BANKS-1:0][    KEY_W-1:0] req_key,
    output logic  [          3:0]                req_copies,
    output logic                                 req_discard,
    input  logic  [NUM_BANKS-1:0]                grant,
    input  logic  [NUM_BANKS-1:0]                rsp_hit,
    input  logic  [NUM_BANKS-1:0][CELL_BITS-1:0] rsp_data,
    input  cell_t [NUM_BANKS-1:0]                rsp_link,

    // credit
    output logic                        credit_valid,
    output tclass_t                     credit_class,
    output logic    [FRAME_CELLS_W-1:0] credit_cells,

    // editor
    output logic                          frame_valid,
    output logic      [        LEN_W-1:0] frame_length,
    output logic      [       PORT_W-1:0] frame_src_port,
    output ptp_time_t                     frame_ts,
    output elapsed_t                      frame_elapsed,
    output edit_t                         frame_edit,
    output logic                          start_ok,
    input  logic      [ WORD_INDEX_W-1:0] word_index,
    output logic      [             63:0] word_lo,
    output logic      [             31:0] word_hi,
    output logic                          word_lo_present,
    output logic                          word_hi_present,
    input  logic                          in_frame,
    input  logic                          held,
    input  logic                          sop_taken,
    input  logic                          head_pop,
    input  logic                          out_free,
    input  logic      [FRAME_CELLS_W-1:0] cells_consumed,
    input  logic                          frame_done,

    // start on the MAC and the descriptor freed by it
    input  logic                     mac_start,
    output logic                     start_valid,
    output logic [DESC_INDEX_W-1:0]  start_index,

    // frames handed back when the offered sop beat fails its start permit
    input  logic                                 permit_fail,
    output logic                                 permit_hold,
    output logic                                 withdrawing,
    output logic                                 return_valid,
    output logic    [     1:0]                   return_frames,
    output tclass_t [     1:0]                   return_class,
    output logic    [     1:0][DESC_INDEX_W-1:0] return_index,
    output logic    [     1:0][       LEN_W-1:0] return_length,
    input  logic                                 return_done,

    // a read counts toward the cell's copies only once its frame has started
    output logic                   read_counts,
    output logic  [1:0]            defer_push,
    output cell_t [1:0]            defer_cell,
    output logic  [1:0][NB_W-1:0]  defer_bank,
    output logic  [3:0]            defer_copies,
    input  logic                   defer_room
);

  localparam logic [KEY_W-1:0] DISCARD_KEY = '1;
  localparam int FIRST_AGE_W = 2;

  typedef struct packed {
    desc_t                   desc;
    logic [DESC_INDEX_W-1:0] index;
    tclass_t                 tclass;
    logic [SEQ_W-1:0]        base;
  } frame_entry_t;

  // read side
  logic                             read_active;
  logic                             read_discard;
  tclass_t                          read_class;
  logic         [FRAME_CELLS_W-1:0] read_cells;
  logic         [FRAME_CELLS_W-1:0] read_last_cell;
  logic         [              1:0] read_last_short;
  logic         [        SEQ_W-1:0] read_base;
  logic         [              3:0] read_copies;
  logic         [        SEQ_W-1:0] alloc_seq;
  logic         [       SLOT_W-1:0] alloc_slot;

  logic         [  FRAME_CELLS_W:0] next_cell       [NUM_BANKS];
  logic         [        SEQ_W-1:0] read_distance   [NUM_BANKS];
  logic         [        SEQ_W-1:0] start_distance;
  logic         [              4:0] read_words      [NUM_BANKS];
  logic         [              4:0] start_words_ahead;
  logic         [              1:0] ahead_short;
  cell_t                            next_addr       [NUM_BANKS];
  logic         [    NUM_BANKS-1:0] in_flight;
  logic         [       SLOT_W-1:0] next_slot       [NUM_BANKS];
  logic         [       SLOT_W-1:0] in_flight_slot  [NUM_BANKS];
  logic         [    NUM_BANKS-1:0] in_flight_link;
  logic         [    NUM_BANKS-1:0] in_flight_discard;
  logic         [    NUM_BANKS-1:0] in_flight_stale;
  logic         [    NUM_BANKS-1:0] in_flight_defer;
  cell_t                            in_flight_cell  [NUM_BANKS];

  // cell ring: the cell being sent and seven more
  logic         [        SLOTS-1:0] slot_valid;
  logic         [    CELL_BITS-1:0] slot_data       [    SLOTS];
  logic         [        SLOTS-1:0] slot_defer;
  cell_t                            slot_cell       [    SLOTS];
  logic         [         NB_W-1:0] slot_bank       [    SLOTS];
  logic         [        SEQ_W-1:0] oldest;
  logic         [       SLOT_W-1:0] oldest_slot;

  // frames waiting for or in transmission
  frame_entry_t                     frame_entry     [        2];
  logic         [              1:0] frame_count;

  // The next descriptor may land while the last reads of the frame before are still in flight,
  // since every read carries its own slot and discard flag to its response. It is chosen no
  // earlier than four cells before the end of the frame ahead, and the choice takes effect only in
  // a cycle in which that frame has started or its MAC takes its sop beat, so a frame of up to
  // four cells is followed at its start. The reader asks in every cycle until then, from the cycle
  // the head frame's reads are granted, and the scheduler's pick of each such cycle lapses but
  // shows its descriptor (peek). The reader reads the peeked frame's cells ahead as a frame that
  // has not been taken (spec), keeps them when the pick at the start takes the same frame, and
  // drops them when it takes another.
  logic                             read_free;
  logic                             reads_left;
  logic                             head_ending;
  logic                             head_started;
  logic                             want_sure;
  logic                             want_sure_d;
  logic                             head_on_wire;
  logic                             spec;

  assign read_free = !read_active || !reads_left;
  assign head_ending = frame_entry[0].base + SEQ_W'(frame_entry[0].desc.frame.cells) - oldest
      <= SEQ_W'(URGENT_CELLS - 1);
  // A frame that has not started can still go back to its queue and would link to a discard popped
  // behind it, so a reader takes discards only while every frame it holds is on the wire. At a
  // link fault such a frame goes back first (fault_return).
  assign want_discard = read_free && (frame_count == 2'd0 || (frame_count == 2'd1 && head_on_wire));
  assign want_frame = spec
      || (read_free && (frame_count == 2'd0 || (frame_count == 2'd1 && head_ending)));
  assign want_sure = read_free
      && (frame_count == 2'd0 || (frame_count == 2'd1 && head_ending && head_started));
  assign take_pick = want_sure_d || head_started;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_done || withdrawing) begin
      head_started <= 1'b0;
    end else if (sop_taken) begin
      head_started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || withdrawing) begin
      want_sure_d <= 1'b0;
    end else begin
      want_sure_d <= want_sure;
    end
  end

  // A frame read ahead is kept when the next pick or peek names it again, unless the head frame
  // ends in that cycle. Otherwise it is dropped, and a frame picked or peeked in the same cycle
  // takes its place in the ring.
  logic take;
  logic same_spec;
  logic keep_spec;
  logic drop;
  logic new_frame;

  assign take = load || peek;
  assign same_spec = spec && load_index == frame_entry[1].index;
  assign keep_spec = take && same_spec && !frame_done;
  assign drop = spec && (frame_done || (take && !same_spec));
  assign new_frame = take && !keep_spec;

  always_ff @(posedge clk) begin
    if (!rst_n || withdrawing) begin
      spec <= 1'b0;
    end else if (keep_spec) begin
      spec <= !load;
    end else if (new_frame && !load_discard) begin
      spec <= peek;
    end else if (drop) begin
      spec <= 1'b0;
    end
  end

  // The head frame is on the wire from the cycle after its MAC takes the sop beat. Only then do
  // its reads count and is its descriptor freed, because before that it can still be handed back.
  logic read_is_head;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_done) begin
      head_on_wire <= 1'b0;
    end else if (mac_start) begin
      head_on_wire <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
    end else begin
      start_valid <= mac_start;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_start) begin
      start_index <= frame_entry[0].index;
    end
  end

  assign read_is_head = frame_count != 2'd0 && read_base == frame_entry[0].base;
  assign read_counts = read_discard || (read_is_head && head_on_wire);

  // A sop beat offered without its permit is withdrawn in the next cycle, and every frame the
  // reader holds goes back to its queue: the head frame and the one picked behind it. The
  // request is registered without the MAC's ready, so a MAC that took the beat in that cycle
  // cancels it through the start.
  // A head frame that has not started while frames are discarded at a link fault is withdrawn in
  // the same way. It cannot start while the fault lasts, and the frames behind it must reach the
  // head to be discarded. The fault is registered here, so the request is formed from registers.
  logic withdraw_request;
  logic discarding_q;
  logic fault_return;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discarding_q <= 1'b0;
    end else begin
      discarding_q <= discarding;
    end
  end

  assign fault_return = discarding_q && frame_count != 2'd0 && !head_on_wire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      withdraw_request <= 1'b0;
    end else begin
      withdraw_request <= (permit_fail || fault_return) && !withdraw_request && !return_valid;
    end
  end

  assign withdrawing = withdraw_request && !head_on_wire;
  assign permit_hold = withdraw_request;

  // a frame read ahead was never taken from its queue, so it does not go back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid  <= 1'b0;
      return_frames <= '0;
    end else if (withdrawing) begin
      return_valid  <= 1'b1;
      return_frames <= {frame_count == 2'd2 && !spec, frame_count != 2'd0};
    end else if (return_done) begin
      return_valid <= 1'b0;
    end
  end

  // the entries stay as they were until the next frame is pushed, after the return
  for (genvar k = 0; k < 2; k++) begin : g_return
    assign return_class[k]  = frame_entry[k].tclass;
    assign return_index[k]  = frame_entry[k].index;
    assign return_length[k] = frame_entry[k].desc.length;
  end

  // ring slots wrap modulo a power of two
  function automatic logic [SLOT_W-1:0] slot_add(input logic [SLOT_W-1:0] slot,
                                                 input logic [SLOT_W-1:0] step);
    return slot + step;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_age(input logic [SLOT_W-1:0] slot,
                                                 input logic [SLOT_W-1:0] first);
    return slot - first;
  endfunction

  // ring cells of the frame read ahead, which follow the head frame's at most four
  logic [SEQ_W-1:0]  behind_from;
  logic [SLOT_W-1:0] behind_slot;
  logic              read_behind;

  assign behind_from = frame_entry[1].base - oldest;
  assign behind_slot = slot_add(oldest_slot, behind_from[SLOT_W-1:0]);
  assign read_behind = read_base == frame_entry[1].base;

  // a frame taken in the cycle one is dropped starts at the dropped frame's first cell
  logic [SEQ_W-1:0]  load_base;
  logic [SLOT_W-1:0] load_slot;

  assign load_base = drop ? frame_entry[1].base : alloc_seq;
  assign load_slot = drop ? behind_slot : alloc_slot;

  // requests
  logic [  NUM_BANKS-1:0] rsp_taken;
  logic [            2:0] words_in_cell;

  // Only the first five ring cells from the one on the wire carry a deadline, from the cycle the
  // frame's sop is loaded; all other requests follow them in the same order of words ahead. While a
  // frame is on the wire the next frame's first cells count from its remaining cells, so a reader
  // near the end of a frame is not starved of the next one's first read.
  // The last cell of a frame is ranked as if it were full. Its grant frees the reader for the next
  // frame, which must be read in time for the MAC's earliest start after the eop, and a short last
  // cell ends the frame up to 3 words sooner than its own deadline allows for. The first cell of
  // every bank is ranked by the frame's first word, because the sop waits for all of them.
  logic                   sending;
  logic                   start_next;
  logic                   read_fresh;
  logic [FIRST_AGE_W-1:0] first_age;
  logic                   first_rank;
  logic [      KEY_W-1:0] first_key;

  // A frame that will load its sop beat in the next cycle counts as sending, so that a cell
  // whose link comes with the first cell's response is urgent from its request.
  assign sending = in_frame ? !held
      : ((start_ok || start_next) && out_free && read_base == frame_entry[0].base);

  // The first reads of a frame that reached an idle port straight from its enqueue go ahead of all
  // others, the oldest first, which keeps the port's latency bound whatever the other ports send.
  // Such frames come at most one a cycle. The idle time keeps a port that has just passed a request
  // from passing it again this way.
  assign first_rank = read_fresh && port_idle && !in_frame && frame_count != 2'd0
      && read_base == frame_entry[0].base;
  assign first_key = {{(KEY_W - FIRST_AGE_W) {1'b0}}, ~first_age};
  // responses to reads of frames handed back are dropped
  logic [NUM_BANKS-1:0] rsp_arrive;

  assign rsp_arrive = rsp_hit & in_flight;
  assign rsp_taken = rsp_arrive & ~in_flight_stale;

  // reads of frames handed back or dropped, from the cycle they go
  logic [NUM_BANKS-1:0] in_flight_behind;
  logic [NUM_BANKS-1:0] going_stale;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_behind
    assign in_flight_behind[b] = SEQ_W'(slot_age(in_flight_slot[b], oldest_slot)) >= behind_from;
    assign going_stale[b] = withdrawing ? (grant[b] && !read_discard)
        || (in_flight[b] && !rsp_arrive[b] && !in_flight_discard[b])
        : drop && ((grant[b] && read_behind)
        || (in_flight[b] && !rsp_arrive[b] && in_flight_behind[b]));
  end

  // Words the editor has taken since the oldest ring cell. The oldest cell moves a cycle after the
  // word index enters the next cell, and in that cycle the index stands at the next cell's first
  // word, so the count is 4 there rather than 0. The index moves by one word at most, so it has
  // entered a cell when it stands at the cell's first word and stood at a last word before.
  logic last_word_before;
  logic cell_entered;

  always_ff @(posedge clk) begin
    last_word_before <= word_index[1:0] == 2'd3;
  end

  assign cell_entered = in_frame && last_word_before && word_index[1:0] == 2'd0;
  assign words_in_cell = !in_frame ? 3'd0 : {cell_entered, word_index[1:0]};

  // Ring slot of each read in flight, and the reads that land there. The response is taken in
  // only after the slot select, which keeps it off the select on its way to the start threshold.
  logic [SLOTS-1:0][NUM_BANKS-1:0] slot_read;
  logic [SLOTS-1:0][NUM_BANKS-1:0] slot_landing;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        slot_read[s][b] = in_flight_slot[b] == SLOT_W'(s);
        slot_landing[s][b] = slot_read[s][b] && !in_flight_discard[b];
      end
    end
  end

  // The editor of a frame whose tag is popped takes half of the next stored word with each beat,
  // so from the cycle it loads the sop beat it needs every later word one beat sooner than the
  // word index says. The head frame's own cells count this before its sop too, which keeps the
  // start test off the key.
  logic pop_demand;
  logic pop_started;

  assign pop_demand = head_pop && (in_frame || read_base == frame_entry[0].base);
  assign pop_started = in_frame && head_pop;
  assign req_copies = read_copies;
  assign req_discard = read_discard;

  logic [NUM_BANKS-1:0]      cells_left;
  logic [NUM_BANKS-1:0]      bank_free;
  logic [NUM_BANKS-1:0]      start_cell;
  logic [NUM_BANKS-1:0]      last_cell;
  logic [NUM_BANKS-1:0][4:0] words_ahead;
  logic [NUM_BANKS-1:0][4:0] rank_words;
  logic [            4:0]    start_words;
  logic                      start_urgent;

  assign reads_left = cells_left != '0;
  assign start_words = start_words_ahead - {2'b00, words_in_cell} - {4'b0000, pop_started};
  assign start_urgent = sending && start_distance < SEQ_W'(URGENT_CELLS);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_request
    logic [SEQ_W-1:0] distance;
    logic             urgent;

    assign distance = read_distance[b];
    assign words_ahead[b] = read_words[b] - {2'b00, words_in_cell} - {4'b0000, pop_demand};

    // start cells ranked by the frame's first word, the last cell by its end and never below zero
    assign start_cell[b] = next_cell[b] < (FRAME_CELLS_W + 1)'(NUM_BANKS);
    assign last_cell[b] = next_cell[b] == {1'b0, read_last_cell};
    assign rank_words[b] = start_cell[b] ? start_words
        : !last_cell[b] ? words_ahead[b]
        : words_ahead[b] < {3'b000, read_last_short} ? '0
        : words_ahead[b] - {3'b000, read_last_short};
    // a last cell is urgent one cell sooner, since its grant also frees the reader for the next frame
    assign urgent = start_cell[b] ? start_urgent
        : sending && distance < SEQ_W'(last_cell[b] ? URGENT_CELLS + 1 : URGENT_CELLS);

    assign cells_left[b] = next_cell[b] < {1'b0, read_cells};
    // A bank is asked again in the cycle its read returns, for the cell that the returning link
    // names or, when it names none, for the next frame's first cell there. The link goes only
    // through the cell select, beside the key.
    assign bank_free[b] = !in_flight[b] || rsp_taken[b];
    assign req_valid[b] = read_active && bank_free[b] && cells_left[b]
        && (read_discard || distance < SEQ_W'(SLOTS));
    assign req_cell[b] = (rsp_taken[b] && in_flight_link[b]) ? rsp_link[b] : next_addr[b];
    assign req_key[b] = read_discard ? DISCARD_KEY
        : (first_rank && distance < SEQ_W'(NUM_BANKS)) ? first_key
        : {!urgent, 1'b1, rank_words[b], PREEMPTABLE};
  end

  // cell number of a frame's first cell in bank b
  function automatic logic [NB_W-1:0] bank_offset(input logic [NB_W-1:0] bank,
                                                  input logic [NB_W-1:0] first);
    logic [NB_W-1:0] offset;
    offset = bank - first;
    return offset;
  endfunction

  // words missing from a full last cell, from the stored length
  function automatic logic [1:0] missing_words(input logic [4:0] length_low);
    return ~2'((length_low - 5'd1) >> 3);
  endfunction

  // read side control
  // A frame is read whole with its last response, which comes a fixed time after its last grant,
  // so that is timed from the grants rather than counted from responses that may land after the
  // next frame's descriptor, and the frame's own fields go along.
  logic                     reads_granted;
  logic                     finish_due;
  logic                     read_finish;
  logic [        SEQ_W-1:0] finish_base;
  logic                     finish_discard;
  tclass_t                  finish_class;
  logic [FRAME_CELLS_W-1:0] finish_cells;

  assign reads_granted = read_active && !reads_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_discard <= 1'b0;
      alloc_seq <= '0;
      alloc_slot <= '0;
      read_fresh <= 1'b0;
      first_age <= '0;
      in_flight <= '0;
      in_flight_stale <= '0;
      finish_due <= 1'b0;
      read_finish <= 1'b0;
    end else begin
      // the reads of a dropped frame are never finished
      finish_due <= reads_granted && !drop;
      read_finish <= finish_due && !(withdrawing && !finish_discard) && !drop;
      if (new_frame) begin
        first_age <= '0;
      end else if (first_age != '1) begin
        first_age <= first_age + 1'b1;
      end
      if (new_frame) begin
        read_active  <= 1'b1;
        read_discard <= load_discard;
        read_fresh   <= load_fresh && !load_discard;
      end else if (reads_granted || (withdrawing && !read_discard) || (drop && read_behind)) begin
        read_active <= 1'b0;
      end
      // The next frame's cells follow this one's in the ring. A frame handed back or dropped takes
      // its ring slots with it.
      if (withdrawing) begin
        alloc_seq  <= oldest;
        alloc_slot <= oldest_slot;
      end else if (new_frame && !load_discard) begin
        alloc_seq  <= load_base + SEQ_W'(load_desc.frame.cells);
        alloc_slot <= slot_add(load_slot, load_desc.frame.cells[SLOT_W-1:0]);
      end else if (drop) begin
        alloc_seq  <= frame_entry[1].base;
        alloc_slot <= behind_slot;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (grant[b]) begin
          in_flight[b] <= 1'b1;
        end else if (rsp_arrive[b]) begin
          in_flight[b] <= 1'b0;
        end
        if (going_stale[b]) begin
          in_flight_stale[b] <= 1'b1;
        end else if (grant[b] || rsp_arrive[b]) begin
          in_flight_stale[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reads_granted) begin
      finish_base <= read_base;
      finish_discard <= read_discard;
      finish_class <= read_class;
      finish_cells <= read_cells;
    end
    if (new_frame) begin
      read_class <= load_class;
      read_cells <= load_desc.frame.cells;
      read_last_cell <= load_desc.frame.cells - 1'b1;
      read_last_short <= missing_words(load_desc.length[4:0]);
      read_base <= load_base;
      read_copies <= load_desc.copies;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (new_frame) begin
        next_cell[b] <= (FRAME_CELLS_W + 1)'(bank_offset(
            NB_W'(b), load_desc.frame.first_bank[NB_W-1:0]
        ));
        next_addr[b] <= load_desc.frame.first_cell[b];
        next_slot[b] <= slot_add(
            load_slot, SLOT_W'(bank_offset(NB_W'(b), load_desc.frame.first_bank[NB_W-1:0]))
        );
      end else if (grant[b]) begin
        next_cell[b] <= next_cell[b] + (FRAME_CELLS_W + 1)'(NUM_BANKS);
        next_slot[b] <= slot_add(next_slot[b], SLOT_W'(NUM_BANKS));
      end
      if (grant[b]) begin
        in_flight_slot[b] <= next_slot[b];
        in_flight_cell[b] <= req_cell[b];
        in_flight_defer[b] <= !read_counts;
        in_flight_link[b] <= next_cell[b] + (FRAME_CELLS_W + 1)'(NUM_BANKS) < {1'b0, read_cells};
        in_flight_discard[b] <= read_discard;
      end
      // a stale read names no further cell, so a frame picked again can be handed over at once
      if (going_stale[b]) begin
        in_flight_link[b] <= 1'b0;
      end
      // the link of a dropped frame's response must not replace the first cell of the frame
      // taken in its place
      if (rsp_taken[b] && in_flight_link[b] && !new_frame) begin
        next_addr[b] <= rsp_link[b];
      end
    end
  end

  // frame list
  logic       frame_push;
  logic       push_head;
  logic [1:0] count_kept;

  assign frame_push = new_frame && !load_discard;
  assign count_kept = frame_count - 2'(drop);
  assign push_head = count_kept == 2'd0 || (count_kept == 2'd1 && frame_done);
  assign frame_valid = frame_count != 2'd0;
  assign frame_length = frame_entry[0].desc.length;
  assign frame_src_port = frame_entry[0].desc.src_port;
  assign frame_ts = frame_entry[0].desc.ts;
  assign frame_elapsed = frame_entry[0].desc.elapsed;
  assign frame_edit = frame_entry[0].desc.edit;

  always_ff @(posedge clk) begin
    if (!rst_n || withdrawing) begin
      frame_count <= '0;
    end else begin
      frame_count <= count_kept + 2'(frame_push) - 2'(frame_done);
    end
  end

  always_ff @(posedge clk) begin
    if (frame_done) begin
      frame_entry[0] <= frame_entry[1];
    end
    if (frame_push) begin
      if (push_head) begin
        frame_entry[0] <= '{desc: load_desc, index: load_index, tclass: load_class, base: load_base};
      end else begin
        frame_entry[1] <= '{desc: load_desc, index: load_index, tclass: load_class, base: load_base};
      end
    end
  end

  // A frame's credit goes out once it has been read whole and has started, whichever comes last,
  // so that a frame handed back is never credited. A discarded frame is credited when read whole.
  logic [1:0] read_done;
  logic [1:0] read_done_now;
  logic       finish_credit;
  logic       start_credit;
  logic       credit_held;
  tclass_t    credit_held_class;
  logic [FRAME_CELLS_W-1:0] credit_held_cells;

  for (genvar k = 0; k < 2; k++) begin : g_read_done
    assign read_done_now[k] = read_done[k] || (read_finish && !finish_discard
        && frame_count > 2'(k) && finish_base == frame_entry[k].base);
  end

  assign finish_credit = read_finish && (finish_discard
      || (frame_count != 2'd0 && finish_base == frame_entry[0].base && head_on_wire));
  assign start_credit = mac_start && read_done_now[0];

  always_ff @(posedge clk) begin
    if (!rst_n || withdrawing) begin
      read_done <= '0;
    end else begin
      if (frame_done) begin
        read_done <= {1'b0, read_done_now[1]};
      end else begin
        read_done <= read_done_now;
      end
      if (frame_push) begin
        if (push_head) begin
          read_done[0] <= 1'b0;
        end else begin
          read_done[1] <= 1'b0;
        end
      end
      if (drop) begin
        read_done[1] <= 1'b0;
        if (frame_done) begin
          read_done[0] <= 1'b0;
        end
      end
    end
  end

  // a start credit that meets a discard's credit waits a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_valid <= 1'b0;
      credit_held  <= 1'b0;
    end else begin
      credit_valid <= credit_held || finish_credit || start_credit;
      credit_held  <= (credit_held && (finish_credit || start_credit))
          || (finish_credit && start_credit);
    end
  end

  always_ff @(posedge clk) begin
    if (credit_held) begin
      credit_class <= credit_held_class;
      credit_cells <= credit_held_cells;
    end else if (finish_credit) begin
      credit_class <= finish_class;
      credit_cells <= finish_cells;
    end else if (start_credit) begin
      credit_class <= frame_entry[0].tclass;
      credit_cells <= frame_entry[0].desc.frame.cells;
    end
    if (credit_held && finish_credit) begin
      credit_held_class <= finish_class;
      credit_held_cells <= finish_cells;
    end else if (start_credit) begin
      credit_held_class <= frame_entry[0].tclass;
      credit_held_cells <= frame_entry[0].desc.frame.cells;
    end
  end

  // ring release
  logic [SEQ_W-1:0] head_base;
  logic [SEQ_W-1:0] next_oldest;
  logic [SEQ_W-1:0] released;

  assign head_base = frame_entry[0].base;
  assign next_oldest = frame_done ? head_base + SEQ_W'(frame_entry[0].desc.frame.cells)
      : in_frame ? head_base + SEQ_W'(cells_consumed) : oldest;
  assign released = next_oldest - oldest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest <= '0;
      oldest_slot <= '0;
      slot_valid <= '0;
    end else begin
      oldest <= next_oldest;
      oldest_slot <= slot_add(oldest_slot, SLOT_W'(released));
      for (int s = 0; s < SLOTS; s++) begin
        if (SEQ_W'(slot_age(SLOT_W'(s), oldest_slot)) < released) begin
          slot_valid[s] <= 1'b0;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if ((slot_landing[s] & rsp_taken) != '0) begin
          slot_valid[s] <= 1'b1;
        end
      end
      if (withdrawing) begin
        slot_valid <= '0;
      end else if (drop) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (SEQ_W'(slot_age(SLOT_W'(s), oldest_slot)) >= behind_from) begin
            slot_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Cells read before their frame started are counted as the editor releases them, at most two
  // a cycle, the last cell of a popped frame coming with the one before it.
  logic [SLOT_W-1:0] second_slot;

  assign second_slot = slot_add(oldest_slot, SLOT_W'(1));
  assign defer_push[0] = released != '0 && slot_valid[oldest_slot] && slot_defer[oldest_slot];
  assign defer_push[1] = released > SEQ_W'(1) && slot_valid[second_slot]
      && slot_defer[second_slot];
  assign defer_cell[0] = slot_cell[oldest_slot];
  assign defer_cell[1] = slot_cell[second_slot];
  assign defer_bank[0] = slot_bank[oldest_slot];
  assign defer_bank[1] = slot_bank[second_slot];
  assign defer_copies = frame_entry[0].desc.copies;

  // words missing from the last cell of the frame on the wire while the reads are for the next one
  // The next frame's words ahead are counted from the ring cells, so they are shortened by this
  // amount to give the true words ahead after a short last cell.
  logic [1:0] next_ahead_short;
  logic       ahead_shortened;

  always_comb begin
    next_ahead_short = ahead_short;
    if (new_frame) begin
      next_ahead_short = (count_kept == 2'd1 && !frame_done)
          ? missing_words(frame_entry[0].desc.length[4:0]) : 2'd0;
    end else if (frame_done || withdrawing || drop) begin
      next_ahead_short = 2'd0;
    end
  end

  assign ahead_shortened = next_ahead_short != 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_short <= '0;
    end else begin
      ahead_short <= next_ahead_short;
    end
  end

  // distance of each bank's next cell from the oldest ring cell
  // It is formed from the next cycle's values, so the urgency key starts at a register rather than
  // behind two adders. The grant only picks one of two sums, to keep it off the adders. The words
  // ahead are registered the same way, a shortened count taking the sums less one cell, which are
  // formed beside them (a + ~b is a - b - 1).
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_distance
    logic [SEQ_W-1:0] load_position;
    logic [SEQ_W-1:0] load_distance;
    logic [SEQ_W-1:0] kept_distance;
    logic [SEQ_W-1:0] granted_distance;
    logic [      2:0] load_less;
    logic [      2:0] kept_less;
    logic [      2:0] granted_less;
    logic [      2:0] next_cells;
    logic [      2:0] next_less;

    assign load_position = load_base + SEQ_W'(bank_offset(
        NB_W'(b), load_desc.frame.first_bank[NB_W-1:0]
    ));
    assign load_distance = load_position - next_oldest;
    assign kept_distance = read_distance[b] - released;
    assign granted_distance = kept_distance + SEQ_W'(NUM_BANKS);
    assign load_less = 3'(load_position + ~next_oldest);
    assign kept_less = 3'(read_distance[b] + ~released);
    assign granted_less = kept_less + 3'(NUM_BANKS);

    always_comb begin
      if (new_frame) begin
        next_cells = load_distance[2:0];
        next_less  = load_less;
      end else if (grant[b]) begin
        next_cells = granted_distance[2:0];
        next_less  = granted_less;
      end else begin
        next_cells = kept_distance[2:0];
        next_less  = kept_less;
      end
    end

    always_ff @(posedge clk) begin
      if (new_frame) begin
        read_distance[b] <= load_distance;
      end else if (grant[b]) begin
        read_distance[b] <= granted_distance;
      end else begin
        read_distance[b] <= kept_distance;
      end
      read_words[b] <= {ahead_shortened ? next_less : next_cells, -next_ahead_short};
    end
  end

  // distance of the frame's first cell, for the rank of the cells the sop waits for
  logic [SEQ_W-1:0] next_start_distance;
  logic [      2:0] next_start_less;

  always_comb begin
    if (new_frame) begin
      next_start_distance = load_base - next_oldest;
      next_start_less = 3'(load_base + ~next_oldest);
    end else begin
      next_start_distance = start_distance - released;
      next_start_less = 3'(start_distance + ~released);
    end
  end

  always_ff @(posedge clk) begin
    start_distance <= next_start_distance;
    start_words_ahead <= {
      ahead_shortened ? next_start_less : next_start_distance[2:0], -next_ahead_short
    };
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic                 write;
    logic [CELL_BITS-1:0] write_data;
    cell_t                write_cell;
    logic [     NB_W-1:0] write_bank;
    logic                 write_defer;

    always_comb begin
      write = 1'b0;
      write_data = rsp_data[0];
      write_cell = in_flight_cell[0];
      write_bank = '0;
      write_defer = in_flight_defer[0];
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rsp_taken[b] && slot_read[s][b]) begin
          write = slot_landing[s][b];
          write_data = rsp_data[b];
          write_cell = in_flight_cell[b];
          write_bank = NB_W'(b);
          write_defer = in_flight_defer[b];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        slot_data[s] <= write_data;
        slot_cell[s] <= write_cell;
        slot_bank[s] <= write_bank;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_defer[s] <= 1'b0;
      end else if (write) begin
        slot_defer[s] <= write_defer;
      end
    end
  end

  // start threshold: the first cell in the ring, the others granted, since a granted read lands
  // 4 cycles after its grant, before the editor needs the cell
  logic [SLOTS-1:0] start_needed;
  logic [SLOTS-1:0] start_first;
  logic [SLOTS-1:0] slot_in_flight;

  always_comb begin
    start_needed = '0;
    start_first = '0;
    start_first[oldest_slot] = 1'b1;
    for (int k = 0; k < START_CELLS; k++) begin
      if (FRAME_CELLS_W'(k) < frame_entry[0].desc.frame.cells) begin
        start_needed[slot_add(oldest_slot, SLOT_W'(k))] = 1'b1;
      end
    end
    slot_in_flight = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (in_flight[b] && !in_flight_stale[b] && !in_flight_discard[b]) begin
        slot_in_flight[in_flight_slot[b]] = 1'b1;
      end
    end
  end

  assign start_ok = frame_valid && !in_frame && oldest == head_base && defer_room
      && (start_needed & ~slot_valid & (start_first | ~slot_in_flight)) == '0;

  // the start threshold met in the next cycle by the first cell's response, from registers only
  logic first_landing;

  assign first_landing = (slot_landing[oldest_slot] & rsp_taken) != '0;

  assign start_next = frame_valid && !in_frame && oldest == head_base && defer_room
      && first_landing && (start_needed & ~slot_valid & ~start_first & ~slot_in_flight) == '0;

  // word reads for the editor, whose cells sit at most two past the oldest
  logic [WORD_INDEX_W-1:0] word_index_next;
  logic [WORD_INDEX_W-3:0] oldest_cell;
  logic [             1:0] lo_offset;
  logic [             1:0] hi_offset;
  logic [      SLOT_W-1:0] lo_slot;
  logic [      SLOT_W-1:0] hi_slot;
  logic [   CELL_BITS-1:0] lo_cell;
  logic [   CELL_BITS-1:0] hi_cell;

  assign word_index_next = word_index + 1'b1;
  assign oldest_cell = (WORD_INDEX_W - 2)'(oldest - head_base);
  assign lo_offset = 2'(word_index[WORD_INDEX_W-1:2] - oldest_cell);
  assign hi_offset = 2'(word_index_next[WORD_INDEX_W-1:2] - oldest_cell);
  assign lo_slot = slot_add(oldest_slot, {1'b0, lo_offset});
  assign hi_slot = slot_add(oldest_slot, {1'b0, hi_offset});

  always_comb begin
    word_lo_present = 1'b0;
    word_hi_present = 1'b0;
    lo_cell = slot_data[0];
    hi_cell = slot_data[0];
    for (int s = 0; s < SLOTS; s++) begin
      if (lo_slot == SLOT_W'(s)) begin
        word_lo_present = slot_valid[s];
        lo_cell = slot_data[s];
      end
      if (hi_slot == SLOT_W'(s)) begin
        word_hi_present = slot_valid[s];
        hi_cell = slot_data[s];
      end
    end
  end

  assign word_lo = lo_cell[64*word_index[1:0]+:64];
  assign word_hi = hi_cell[64*word_index_next[1:0]+:32];

endmodule
