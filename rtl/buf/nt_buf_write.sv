module nt_buf_write
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int CHANNEL = 0,
    parameter int PENDING_DEPTH = 128,
    parameter int FRAME_DEPTH = 32,
    parameter int SPARE_DEPTH = 2,
    localparam int PEND_PTR_W = $clog2(PENDING_DEPTH),
    localparam int PEND_ENTRY_W = BANK_W + CELL_W,
    localparam int SPARE_COUNT_W = $clog2(SPARE_DEPTH + 1),
    localparam int RECORD_W = 1 + FRAME_CELLS_W,
    localparam int SEL_W = clog2_min1(NUM_BANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic           beat_valid,
    input logic    [63:0] beat_data,
    input logic    [ 7:0] beat_keep,
    input logic           beat_sop,
    input logic           beat_eop,
    input rx_err_e        beat_err,

    input logic [NUM_BANKS-1:0][BANK_W-1:0] best_bank,

    output logic  [NUM_BANKS-1:0] refill_req,
    input  logic  [NUM_BANKS-1:0] refill_valid,
    input  cell_t [NUM_BANKS-1:0] refill_cell,

    input  logic        [NUM_BANKS-1:0]             room,
    output logic        [          1:0]             push_valid,
    output logic        [          1:0][BANK_W-1:0] push_bank,
    output cell_write_t [          1:0]             push_entry,

    output logic   done_valid,
    output frame_t done_frame,

    input logic verdict_valid,
    input logic verdict_enqueue,

    output logic               ret_valid,
    output logic  [BANK_W-1:0] ret_bank,
    output cell_t              ret_cell,
    input  logic               ret_grant
);

  localparam int BEAT_BITS = 64;
  localparam int BEATS_PER_CELL = CELL_BITS / BEAT_BITS;
  localparam int QUALIFY_BEAT = 7;
  localparam int QUALIFY_KEEP_BIT = 3;
  localparam logic [BANK_W-1:0] LAST_BANK = BANK_W'(NUM_BANKS - 1);
  localparam logic [BANK_W-1:0] PREF_RESET = BANK_W'((CHANNEL / 2) % NUM_BANKS);

  function automatic logic [BANK_W-1:0] next_bank(input logic [BANK_W-1:0] bank);
    return (bank == LAST_BANK) ? '0 : bank + 1'b1;
  endfunction

  // frame state
  logic                      in_frame_q;
  logic  [              1:0] slot_q;
  logic  [              2:0] frame_beat_q;
  logic                      qualified_q;
  logic                      nobuf_q;
  logic  [FRAME_CELLS_W-1:0] cells_q;
  logic  [       BANK_W-1:0] bank_next_q;
  logic  [       BANK_W-1:0] first_bank_q;
  logic  [       BANK_W-1:0] pref_q;
  logic  [    NUM_BANKS-1:0] have_last_q;
  cell_t                     last_cell_q      [      NUM_BANKS];
  cell_t                     first_cell_q     [      NUM_BANKS];
  logic  [    CELL_BITS-1:0] assembly_q;
  logic  [    CELL_BITS-1:0] held_q;

  // spare cells taken ahead from the free lists
  cell_t                     spare_q          [      NUM_BANKS] [SPARE_DEPTH];
  logic  [SPARE_COUNT_W-1:0] spare_count_q    [      NUM_BANKS];

  // pending list
  logic  [     PEND_PTR_W:0] pend_write_q;
  logic  [     PEND_PTR_W:0] pend_head_q;
  logic  [     PEND_PTR_W:0] pend_read_q;
  logic                      late_valid_q;
  logic  [ PEND_ENTRY_W-1:0] late_entry_q;

  // current beat, seen against the frame state
  logic  [              1:0] slot;
  logic  [              2:0] frame_beat;
  logic                      qualified;
  logic                      nobuf;
  logic  [FRAME_CELLS_W-1:0] cells;
  logic  [    NUM_BANKS-1:0] have_last;
  logic  [    CELL_BITS-1:0] cell_now;
  logic                      abort_now;
  logic                      complete;
  logic                      qualify_now;
  logic                      hold_now;

  assign slot = beat_sop ? '0 : slot_q;
  assign frame_beat = beat_sop ? '0 : frame_beat_q;
  assign qualified = beat_sop ? 1'b0 : qualified_q;
  assign nobuf = beat_sop ? 1'b0 : nobuf_q;
  assign cells = beat_sop ? '0 : cells_q;
  assign have_last = beat_sop ? '0 : have_last_q;

  always_comb begin
    cell_now = assembly_q;
    cell_now[slot*BEAT_BITS+:BEAT_BITS] = beat_data;
  end

  // the empty eop beat of a frame aborted in reassembly closes no cell, because the frame is
  // dropped and its beat may come right after another frame's on the line
  assign abort_now = beat_eop && beat_err == RX_ABORT;
  assign complete = beat_valid && !abort_now && (slot == 2'(BEATS_PER_CELL - 1) || beat_eop);
  assign qualify_now = beat_valid && !qualified && frame_beat == 3'(QUALIFY_BEAT) &&
      (!beat_eop || beat_keep[QUALIFY_KEEP_BIT]);
  assign hold_now = beat_valid && !qualified && !qualify_now && slot == 2'(BEATS_PER_CELL - 1);

  // cells asked for this beat and their banks
  logic want_one;
  logic want_two;
  logic [1:0] want;
  logic [BANK_W-1:0] bank_a;
  logic [BANK_W-1:0] bank_b;
  logic [SEL_W-1:0] sel_a;
  logic [SEL_W-1:0] sel_b;
  logic spares_ok;
  logic room_ok;
  logic pend_ok;
  logic [PEND_PTR_W:0] pend_stored;
  logic [PEND_PTR_W+1:0] pend_used;
  logic [1:0] take;

  assign want_two = qualify_now;
  assign want_one = qualified && complete;

  always_comb begin
    want = 2'd0;
    if (want_two) begin
      want = 2'd2;
    end else if (want_one) begin
      want = 2'd1;
    end
  end

  // The beat decides late in the cycle. Both requests, one cell from the next bank and two from
  // the preferred bank on, are judged from registers and the room ahead of it, so the beat only
  // selects an outcome. Neither request can come with a sop, which leaves nobuf at its register.
  logic [BANK_W-1:0] one_bank;
  logic [BANK_W-1:0] two_bank_a;
  logic [BANK_W-1:0] two_bank_b;
  logic [SEL_W-1:0] one_sel;
  logic [SEL_W-1:0] two_sel_a;
  logic [SEL_W-1:0] two_sel_b;
  logic one_ok;
  logic two_ok;
  logic [NUM_BANKS-1:0] give_a;
  logic [NUM_BANKS-1:0] give_b;

  assign one_bank = bank_next_q;
  assign two_bank_a = best_bank[pref_q[SEL_W-1:0]];
  assign two_bank_b = next_bank(two_bank_a);
  assign one_sel = one_bank[SEL_W-1:0];
  assign two_sel_a = two_bank_a[SEL_W-1:0];
  assign two_sel_b = two_bank_b[SEL_W-1:0];

  assign pend_stored = pend_write_q - pend_head_q;
  assign pend_used = (PEND_PTR_W + 2)'(pend_stored) + (PEND_PTR_W + 2)'(late_valid_q);
  assign one_ok = !nobuf_q && spare_count_q[one_sel] != '0 && room[one_sel] &&
      32'(pend_used) + 1 <= PENDING_DEPTH;
  assign two_ok = !nobuf_q && spare_count_q[two_sel_a] != '0 && spare_count_q[two_sel_b] != '0 &&
      room[two_sel_a] && room[two_sel_b] && 32'(pend_used) + 2 <= PENDING_DEPTH;

  always_comb begin
    take = 2'd0;
    if (want_two && two_ok) begin
      take = 2'd2;
    end else if (want_one && one_ok) begin
      take = 2'd1;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_give
    assign give_a[b] = want_two ? two_ok && two_sel_a == SEL_W'(b)
        : want_one && one_ok && one_sel == SEL_W'(b);
    assign give_b[b] = want_two && two_ok && two_sel_b == SEL_W'(b);
  end

  assign bank_a = want_two ? two_bank_a : one_bank;
  assign bank_b = two_bank_b;
  assign sel_a = bank_a[SEL_W-1:0];
  assign sel_b = bank_b[SEL_W-1:0];

  // the request's own terms, seen by the bound checker
  assign spares_ok = spare_count_q[sel_a] != '0 && (want != 2'd2 || spare_count_q[sel_b] != '0);
  assign room_ok = room[sel_a] && (want != 2'd2 || room[sel_b]);
  assign pend_ok = 32'(pend_used) + 32'(want) <= PENDING_DEPTH;

  // cells given out this beat
  cell_t cell_a;
  cell_t cell_b;
  logic  link_a_valid;
  cell_t link_a_cell;

  assign cell_a = want_two ? spare_q[two_sel_a][0] : spare_q[one_sel][0];
  assign cell_b = spare_q[two_sel_b][0];
  assign link_a_valid = have_last[one_sel];
  assign link_a_cell = last_cell_q[one_sel];

  // frame state after this beat
  logic [NUM_BANKS-1:0] have_last_next;
  cell_t last_cell_next[NUM_BANKS];
  cell_t first_cell_next[NUM_BANKS];
  logic [FRAME_CELLS_W-1:0] cells_next;
  logic nobuf_next;
  logic [BANK_W-1:0] first_bank_next;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      have_last_next[b] = have_last[b] || give_a[b] || give_b[b];
      last_cell_next[b] = (give_a[b] || give_b[b]) ? spare_q[b][0] : last_cell_q[b];
      first_cell_next[b] = ((give_a[b] && !have_last[b]) || give_b[b]) ? spare_q[b][0]
          : first_cell_q[b];
    end
  end

  assign cells_next = cells + FRAME_CELLS_W'(take);
  assign nobuf_next = nobuf || (want != 2'd0 && take == 2'd0);
  assign first_bank_next = qualify_now ? bank_a : first_bank_q;

  // frame state registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      slot_q <= '0;
      frame_beat_q <= '0;
      qualified_q <= 1'b0;
      nobuf_q <= 1'b0;
      cells_q <= '0;
      bank_next_q <= '0;
      first_bank_q <= '0;
      pref_q <= PREF_RESET;
      have_last_q <= '0;
    end else if (beat_valid) begin
      in_frame_q <= !beat_eop;
      slot_q <= slot + 1'b1;
      if (frame_beat != 3'(QUALIFY_BEAT)) begin
        frame_beat_q <= frame_beat + 1'b1;
      end else begin
        frame_beat_q <= frame_beat;
      end
      qualified_q <= qualified || qualify_now;
      nobuf_q <= nobuf_next;
      cells_q <= cells_next;
      first_bank_q <= first_bank_next;
      have_last_q <= have_last_next;
      if (take == 2'd2) begin
        bank_next_q <= next_bank(bank_b);
      end else if (take == 2'd1) begin
        bank_next_q <= next_bank(one_bank);
      end
      if (qualify_now) begin
        pref_q <= next_bank(pref_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      assembly_q   <= cell_now;
      last_cell_q  <= last_cell_next;
      first_cell_q <= first_cell_next;
    end
    if (hold_now) begin
      held_q <= cell_now;
    end
  end

  // frame handle, one cycle after eop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= beat_valid && beat_eop;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_eop) begin
      done_frame.first_cell <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (have_last_next[b]) begin
          done_frame.first_cell[b] <= first_cell_next[b];
        end
      end
      done_frame.first_bank <= (cells_next != '0) ? first_bank_next : '0;
      done_frame.cells <= cells_next;
      done_frame.nobuf <= nobuf_next;
    end
  end

  // Spares. The take decision comes late in the beat, so the spares and the count after a take and
  // without one are both formed from registers and the refill, and the take only selects.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_spare
    logic taken;
    logic [SPARE_COUNT_W-1:0] count_kept;
    logic [SPARE_COUNT_W-1:0] count_taken;
    cell_t kept[SPARE_DEPTH];
    cell_t shifted[SPARE_DEPTH];

    assign taken = give_a[b] || give_b[b];
    assign refill_req[b] = 32'(spare_count_q[b]) + 32'(refill_valid[b]) < SPARE_DEPTH;
    assign count_kept = spare_count_q[b] + SPARE_COUNT_W'(refill_valid[b]);
    assign count_taken = count_kept - 1'b1;

    always_comb begin
      for (int s = 0; s < SPARE_DEPTH; s++) begin
        kept[s] = spare_q[b][s];
        if (refill_valid[b] && spare_count_q[b] == SPARE_COUNT_W'(s)) begin
          kept[s] = refill_cell[b];
        end
        shifted[s] = (s < SPARE_DEPTH - 1) ? spare_q[b][(s+1)%SPARE_DEPTH] : spare_q[b][s];
        if (refill_valid[b] && spare_count_q[b] == SPARE_COUNT_W'(s + 1)) begin
          shifted[s] = refill_cell[b];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        spare_count_q[b] <= '0;
      end else begin
        spare_count_q[b] <= taken ? count_taken : count_kept;
      end
    end

    always_ff @(posedge clk) begin
      for (int s = 0; s < SPARE_DEPTH; s++) begin
        spare_q[b][s] <= taken ? shifted[s] : kept[s];
      end
    end
  end

  // cells to the line's bank queues, two when a frame qualifies
  assign push_valid = {take == 2'd2, take != 2'd0};
  assign push_bank = {bank_b, bank_a};
  assign push_entry[0] = '{
          index: cell_a,
          data: (take == 2'd2) ? held_q : cell_now,
          link_valid: take == 2'd1 && link_a_valid,
          link_cell: link_a_cell
      };
  assign push_entry[1] = '{index: cell_b, data: cell_now, link_valid: 1'b0, link_cell: '0};

  // pending list: one write a cycle, a second cell waits a cycle in the late slot
  logic [PEND_ENTRY_W-1:0] entry_a;
  logic [PEND_ENTRY_W-1:0] entry_b;
  logic pend_write;
  logic [PEND_ENTRY_W-1:0] pend_write_entry;
  logic late_valid_next;
  logic [PEND_ENTRY_W-1:0] late_entry_next;

  assign entry_a = {bank_a, cell_a};
  assign entry_b = {bank_b, cell_b};

  always_comb begin
    pend_write = 1'b0;
    pend_write_entry = entry_a;
    late_valid_next = 1'b0;
    late_entry_next = late_entry_q;
    if (late_valid_q) begin
      pend_write = 1'b1;
      pend_write_entry = late_entry_q;
      if (take != 2'd0) begin
        late_valid_next = 1'b1;
        late_entry_next = entry_a;
      end
    end else if (take != 2'd0) begin
      pend_write = 1'b1;
      pend_write_entry = entry_a;
      if (take == 2'd2) begin
        late_valid_next = 1'b1;
        late_entry_next = entry_b;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= late_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    late_entry_q <= late_entry_next;
  end

  // The RAM write is registered, because the take decision comes late. A frame's cells are read
  // back only after its verdict, many cycles after its last write.
  logic                    pend_store;
  logic [  PEND_PTR_W-1:0] pend_store_addr;
  logic [PEND_ENTRY_W-1:0] pend_store_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_store <= 1'b0;
    end else begin
      pend_store <= pend_write;
    end
  end

  always_ff @(posedge clk) begin
    pend_store_addr  <= pend_write_q[PEND_PTR_W-1:0];
    pend_store_entry <= pend_write_entry;
  end

  // frame records and verdicts, in request order
  logic record_push;
  logic [RECORD_W-1:0] record_head;
  logic record_empty;
  logic record_full;
  logic [$clog2(FRAME_DEPTH+1)-1:0] record_count;
  logic verdict_head;
  logic verdict_empty;
  logic verdict_full;
  logic [$clog2(FRAME_DEPTH+1)-1:0] verdict_count;
  logic frame_done;

  assign record_push = beat_valid && beat_eop && beat_err != RX_RUNT;

  nt_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(FRAME_DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data({nobuf_next, cells_next}),
      .pop      (frame_done),
      .pop_data (record_head),
      .empty    (record_empty),
      .full     (record_full),
      .count    (record_count)
  );

  nt_fifo #(
      .WIDTH(1),
      .DEPTH(FRAME_DEPTH)
  ) u_verdicts (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (verdict_valid),
      .push_data(verdict_enqueue),
      .pop      (frame_done),
      .pop_data (verdict_head),
      .empty    (verdict_empty),
      .full     (verdict_full),
      .count    (verdict_count)
  );

  // release or return the oldest decided frame
  logic returning_q;
  logic [FRAME_CELLS_W-1:0] issue_left_q;
  logic [FRAME_CELLS_W-1:0] return_left_q;
  logic read_inflight_q;
  logic decided;
  logic [FRAME_CELLS_W-1:0] head_cells;
  logic release_now;
  logic start_return;
  logic read_issue;
  logic [PEND_ENTRY_W-1:0] pend_read_entry;
  logic [PEND_ENTRY_W-1:0] return_entry;
  logic return_empty;
  logic return_full;
  logic [1:0] return_count;
  logic return_last;

  assign head_cells = record_head[FRAME_CELLS_W-1:0];
  assign decided = !record_empty && !verdict_empty && !returning_q;
  assign release_now = decided && (verdict_head || head_cells == '0);
  assign start_return = decided && !verdict_head && head_cells != '0;
  assign read_issue = returning_q && issue_left_q != '0 &&
      (32'(return_count) + 32'(read_inflight_q)) < 2;
  assign return_last = ret_grant && return_left_q == FRAME_CELLS_W'(1);
  assign frame_done = release_now || return_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returning_q <= 1'b0;
      issue_left_q <= '0;
      return_left_q <= '0;
      read_inflight_q <= 1'b0;
      pend_write_q <= '0;
      pend_head_q <= '0;
      pend_read_q <= '0;
    end else begin
      read_inflight_q <= read_issue;
      pend_write_q <= pend_write_q + (PEND_PTR_W + 1)'(pend_write);
      if (start_return) begin
        returning_q   <= 1'b1;
        issue_left_q  <= head_cells;
        return_left_q <= head_cells;
      end else begin
        if (read_issue) begin
          issue_left_q <= issue_left_q - 1'b1;
        end
        if (ret_grant) begin
          return_left_q <= return_left_q - 1'b1;
        end
        if (return_last) begin
          returning_q <= 1'b0;
        end
      end
      if (release_now) begin
        pend_head_q <= pend_head_q + (PEND_PTR_W + 1)'(head_cells);
        pend_read_q <= pend_read_q + (PEND_PTR_W + 1)'(head_cells);
      end else begin
        if (ret_grant) begin
          pend_head_q <= pend_head_q + 1'b1;
        end
        if (read_issue) begin
          pend_read_q <= pend_read_q + 1'b1;
        end
      end
    end
  end

  nt_ram_1r1w #(
      .DEPTH(PENDING_DEPTH),
      .WIDTH(PEND_ENTRY_W)
  ) u_pending (
      .clk            (clk),
      .write_enable   (pend_store),
      .write_addr     (pend_store_addr),
      .write_data     (pend_store_entry),
      .write_all_tiles(1'b0),
      .read_enable    (read_issue),
      .read_addr      (pend_read_q[PEND_PTR_W-1:0]),
      .read_data      (pend_read_entry)
  );

  nt_fifo #(
      .WIDTH(PEND_ENTRY_W),
      .DEPTH(2)
  ) u_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_inflight_q),
      .push_data(pend_read_entry),
      .pop      (ret_grant),
      .pop_data (return_entry),
      .empty    (return_empty),
      .full     (return_full),
      .count    (return_count)
  );

  assign ret_valid = !return_empty;
  assign ret_bank  = return_entry[PEND_ENTRY_W-1-:BANK_W];
  assign ret_cell  = return_entry[CELL_W-1:0];

endmodule
