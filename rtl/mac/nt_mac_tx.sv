module nt_mac_tx
  import nt_pkg::*;
  import nt_mm_pkg::*;
  import nt_mac_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
           nt_stream_if.sink        tx,
    input  ptp_time_t               stamp_time,
    input  logic                    tx_enable,
    input  logic                    local_fault,
    input  logic                    remote_fault,
    input  logic                    hold,
    input  logic                    frame_hold,
    input  logic                    merge_frame,
    input  logic             [ 7:0] start_smd,
    input  logic             [15:0] resume_code,
    input  logic                    cut_request,
    input  logic             [ 1:0] add_frag_size,
    input  logic                    control_request,
    input  logic             [ 7:0] control_smd,
    input  tx_pace_t                pace_in,
    output tx_pace_t                pace_out,
    output logic                    busy,
    output logic                    start_request,
    output logic                    start,
    output logic                    waiting,
    output logic                    frame_begin,
    output logic                    resume_begin,
    output logic                    control_begin,
    output logic                    suspended,
    output logic             [63:0] line_txd,
    output logic             [ 7:0] line_txc,
    output logic                    on_line,
    output logic                    ts_valid,
    output logic             [ 7:0] ts_tag,
    output ptp_time_t               ts,
    output port_cnt_ev_t            cnt_ev
);

  localparam int COUNT_W = LEN_W + 1;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_DATA,
    GEN_PAD,
    GEN_DISCARD,
    GEN_SUSPEND
  } gen_state_e;

  typedef enum logic [2:0] {
    SLOT_IDLE,
    SLOT_PREAMBLE,
    SLOT_RESUME,
    SLOT_DATA,
    SLOT_ERROR
  } slot_kind_e;

  // slot generator
  gen_state_e                   state;
  logic                         frame_half;
  logic       [    COUNT_W-1:0] byte_count;
  logic       [    COUNT_W-1:0] frame_bytes;
  logic       [            3:0] beat_bytes;
  logic       [            7:0] beat_mask;
  logic                         starting;
  logic                         line_free;
  logic                         control_start;
  logic                         resume_start;
  logic                         suspend_discard;
  logic                         frame_merge;
  logic                         frame_control;
  logic       [    COUNT_W-1:0] frame_length;
  logic       [    COUNT_W-1:0] fragment_bytes;
  logic       [    COUNT_W-1:0] fragment_min;
  logic                         fragment_long;
  logic                         rest_long;
  logic                         cut_now;
  logic                         frame_resumed;
  logic                         rest_short;
  logic                         frame_end;
  logic                         error_end;
  logic       [            4:0] end_offset;
  logic       [            1:0] end_rest;
  logic       [            2:0] next_start;
  logic       [            1:0] next_deficit;
  logic       [            1:0] wait_cycles;
  logic                         start_half;
  logic       [            1:0] deficit;

  slot_kind_e                   gen_kind;
  logic       [           63:0] gen_data;
  logic       [            7:0] gen_mask;
  logic       [            3:0] gen_bytes;
  logic                         gen_last;
  logic                         gen_mcrc;

  // slot pipeline
  slot_kind_e                   slot0_kind;
  logic       [           63:0] slot0_raw;
  logic       [            7:0] slot0_mask;
  logic       [           63:0] slot0_data;
  logic       [            3:0] slot0_bytes;
  logic                         slot0_last;
  logic                         slot0_mcrc;
  logic                         slot0_half;
  logic                         slot0_stamp;
  logic       [            7:0] slot0_tag;

  slot_kind_e                   slot1_kind;
  logic       [           63:0] slot1_data;
  logic       [            3:0] slot1_bytes;
  logic                         slot1_last;
  logic                         slot1_half;
  logic                         slot1_stamp;
  logic       [            7:0] slot1_tag;
  logic       [           31:0] slot1_fcs;

  logic       [           31:0] crc;
  logic       [           31:0] crc_full;
  logic       [           31:0] crc_last;
  logic       [           31:0] fcs;

  logic       [          127:0] tail_data;
  logic       [           15:0] tail_ctrl;
  logic       [           63:0] frame_word;
  logic       [            7:0] frame_ctrl;
  logic       [            1:0] frame_halves;
  logic                         spill_pending;
  logic       [           63:0] spill_data;
  logic       [            7:0] spill_ctrl;
  logic                         spill_high;

  logic       [           63:0] slot2_word;
  logic       [            7:0] slot2_ctrl;
  logic       [            1:0] slot2_halves;
  logic                         slot2_preamble;
  logic                         slot2_begin;
  logic                         slot2_half;
  logic                         slot2_stamp;
  logic       [            7:0] slot2_tag;

  logic                         line_half;
  logic                         shift_half;
  logic       [           31:0] prev_high_word;
  logic       [            3:0] prev_high_ctrl;
  logic                         prev_high_frame;
  logic       [STAMP_LATENCY:0] stamp_delay;
  logic       [            7:0] stamp_tag       [STAMP_LATENCY+1];

  function automatic logic [3:0] bytes_of(input logic [7:0] keep);
    logic [3:0] count;
    count = 4'd0;
    for (int lane = 0; lane < 8; lane++) begin
      if (keep[lane]) begin
        count = 4'(lane + 1);
      end
    end
    return count;
  endfunction

  function automatic logic [7:0] mask_of(input logic [3:0] bytes);
    logic [7:0] mask;
    for (int lane = 0; lane < 8; lane++) begin
      mask[lane] = 4'(lane) < bytes;
    end
    return mask;
  endfunction

  function automatic logic [63:0] mask_bytes(input logic [63:0] data, input logic [7:0] mask);
    logic [63:0] masked;
    for (int lane = 0; lane < 8; lane++) begin
      masked[8*lane+:8] = mask[lane] ? data[8*lane+:8] : 8'h00;
    end
    return masked;
  endfunction

  // frame start, express first, then verify and respond, then frames
  assign line_free = wait_cycles == '0 && !local_fault && !remote_fault;
  assign waiting = state == GEN_IDLE && tx.valid && tx.sop && tx.start_ok && tx_enable
      && !local_fault && !remote_fault;
  assign start_request = waiting && wait_cycles == '0;
  assign control_start = state == GEN_IDLE && line_free && control_request && tx_enable && !hold;
  assign starting = start_request && !hold && !frame_hold && !control_start;
  assign resume_start = state == GEN_SUSPEND && line_free && tx.valid && !hold && !frame_hold;
  assign suspend_discard = state == GEN_SUSPEND && (local_fault || remote_fault);
  assign busy = state == GEN_DATA || state == GEN_PAD;
  assign suspended = state == GEN_SUSPEND;
  assign tx.ready = (state == GEN_DATA && !cut_now) || state == GEN_DISCARD;

  assign start = starting;
  assign frame_begin = starting && merge_frame;
  assign resume_begin = resume_start;
  assign control_begin = control_start;

  // A fragment ends before the beat at byte_count when the fragment so far and the rest of the
  // frame both reach their minimum, so the mCRC goes in a slot of its own.
  assign cut_now = state == GEN_DATA && frame_merge && cut_request && fragment_long && rest_long;

  // A frame whose meta length was larger than its beats can end its last fragment under 60
  // bytes after a cut. It is ended by an error character, so the partner drops it.
  assign rest_short = frame_resumed && tx.eop
      && fragment_bytes + COUNT_W'(beat_bytes) < COUNT_W'(MIN_PAYLOAD_BYTES);

  assign beat_bytes = tx.eop ? bytes_of(tx.keep) : 4'd8;
  assign beat_mask = mask_of(beat_bytes);
  assign frame_bytes = byte_count + COUNT_W'(beat_bytes);

  // Slot generator. The beat's data comes late from the egress stream, so it is registered
  // unmasked beside a byte mask, and slot 0 applies the mask.
  always_comb begin
    gen_kind  = SLOT_IDLE;
    gen_data  = tx.data;
    gen_mask  = beat_mask;
    gen_bytes = 4'd8;
    gen_last  = 1'b0;
    gen_mcrc  = 1'b0;
    frame_end = 1'b0;
    error_end = 1'b0;
    case (state)
      GEN_IDLE: begin
        if (control_start) begin
          gen_kind = SLOT_PREAMBLE;
          gen_data = {control_smd, PREAMBLE_WORD[55:0]};
          gen_mask = '1;
        end else if (starting) begin
          gen_kind = SLOT_PREAMBLE;
          gen_data = {start_smd, PREAMBLE_WORD[55:0]};
          gen_mask = '1;
        end
      end
      GEN_SUSPEND: begin
        if (resume_start) begin
          gen_kind = SLOT_RESUME;
          gen_data = {resume_code, PREAMBLE_WORD[47:0]};
          gen_mask = '1;
        end
      end
      GEN_DATA: begin
        if (cut_now) begin
          gen_kind  = SLOT_DATA;
          gen_bytes = 4'd0;
          gen_last  = 1'b1;
          gen_mcrc  = 1'b1;
        end else if (!tx.valid || tx.err || rest_short) begin
          gen_kind  = SLOT_ERROR;
          error_end = 1'b1;
        end else begin
          gen_kind = SLOT_DATA;
          if (tx.eop && frame_bytes >= COUNT_W'(MIN_PAYLOAD_BYTES)) begin
            gen_bytes = beat_bytes;
            gen_last  = 1'b1;
            frame_end = 1'b1;
          end else if (tx.eop && byte_count + COUNT_W'(WORD_BYTES) >= COUNT_W'(MIN_PAYLOAD_BYTES))
          begin
            gen_bytes = 4'(MIN_PAYLOAD_BYTES % WORD_BYTES);
            gen_last  = 1'b1;
            frame_end = 1'b1;
          end
        end
      end
      GEN_PAD: begin
        gen_kind = SLOT_DATA;
        gen_mask = '0;
        if (byte_count + COUNT_W'(WORD_BYTES) >= COUNT_W'(MIN_PAYLOAD_BYTES)) begin
          gen_bytes = 4'(MIN_PAYLOAD_BYTES % WORD_BYTES);
          gen_last  = 1'b1;
          gen_mcrc  = frame_control;
          frame_end = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= GEN_IDLE;
      frame_half <= 1'b0;
      byte_count <= '0;
      fragment_bytes <= '0;
      frame_merge <= 1'b0;
      frame_control <= 1'b0;
      frame_resumed <= 1'b0;
    end else begin
      case (state)
        GEN_IDLE: begin
          fragment_bytes <= '0;
          if (control_start) begin
            state <= GEN_PAD;
            frame_half <= start_half;
            byte_count <= '0;
            frame_merge <= 1'b0;
            frame_control <= 1'b1;
          end else if (starting) begin
            state <= GEN_DATA;
            frame_half <= start_half;
            byte_count <= '0;
            frame_merge <= merge_frame;
            frame_control <= 1'b0;
            frame_resumed <= 1'b0;
          end
        end
        GEN_SUSPEND: begin
          fragment_bytes <= '0;
          if (suspend_discard) begin
            state <= GEN_DISCARD;
          end else if (resume_start) begin
            state <= GEN_DATA;
            frame_half <= start_half;
            frame_resumed <= 1'b1;
          end
        end
        GEN_DATA: begin
          if (cut_now) begin
            state <= GEN_SUSPEND;
          end else if (error_end) begin
            state <= (tx.valid && tx.eop) ? GEN_IDLE : GEN_DISCARD;
          end else if (frame_end) begin
            state <= GEN_IDLE;
          end else begin
            byte_count <= byte_count + COUNT_W'(WORD_BYTES);
            fragment_bytes <= fragment_bytes + COUNT_W'(WORD_BYTES);
            if (tx.eop) begin
              state <= GEN_PAD;
            end
          end
        end
        GEN_PAD: begin
          byte_count <= byte_count + COUNT_W'(WORD_BYTES);
          if (frame_end) begin
            state <= GEN_IDLE;
          end
        end
        default: begin
          if (tx.valid && tx.eop) begin
            state <= GEN_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (starting) begin
      frame_length <= COUNT_W'(tx.meta.length);
    end
  end

  // fragment limits for the next beat, registered so that ready waits on no compare
  assign fragment_min = COUNT_W'({add_frag_size, 6'd0} + 8'd64);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fragment_long <= 1'b0;
      rest_long <= 1'b0;
    end else if (starting) begin
      fragment_long <= 1'b0;
      rest_long <= COUNT_W'(tx.meta.length) >= COUNT_W'(MIN_PAYLOAD_BYTES);
    end else if (resume_start) begin
      fragment_long <= 1'b0;
    end else if (state == GEN_DATA && !cut_now && !error_end && !frame_end) begin
      fragment_long <= fragment_bytes + COUNT_W'(WORD_BYTES + FCS_BYTES) >= fragment_min;
      rest_long <= frame_length >= byte_count + COUNT_W'(WORD_BYTES + MIN_PAYLOAD_BYTES);
    end
  end

  // Deficit idle count. The terminate position is known in the cycle the last slot is made, so
  // the next start (cycle and half) is fixed there and handed to the other MAC of the port too.
  // The deficit is kept modulo 4, which is the same as taking 4 off when the gap is stretched.
  assign end_offset = {2'b00, frame_half, 2'b00} + (error_end ? 5'd1 : 5'(gen_bytes) + 5'd4);
  assign end_rest = end_offset[1:0];
  assign next_deficit = deficit + end_rest;

  // next start in units of four bytes: the gap rounds down while the deficit allows, else up
  always_comb begin
    if (end_rest == 2'd0 || 3'(deficit) + 3'(end_rest) <= 3'd3) begin
      next_start = end_offset[4:2] + 3'(IFG_BYTES / 4);
    end else begin
      next_start = end_offset[4:2] + 3'(IFG_BYTES / 4) + 3'd1;
    end
  end

  assign pace_out.load = frame_end || error_end || cut_now;
  assign pace_out.wait_cycles = next_start[2:1] - 2'd1;
  assign pace_out.start_half = next_start[0];
  assign pace_out.deficit = next_deficit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles <= '0;
      start_half <= 1'b0;
      deficit <= '0;
    end else if (pace_out.load) begin
      wait_cycles <= pace_out.wait_cycles;
      start_half <= pace_out.start_half;
      deficit <= pace_out.deficit;
    end else if (pace_in.load) begin
      wait_cycles <= pace_in.wait_cycles;
      start_half <= pace_in.start_half;
      deficit <= pace_in.deficit;
    end else if (wait_cycles != '0) begin
      wait_cycles <= wait_cycles - 1'b1;
    end else if (!starting && !control_start && !resume_start) begin
      start_half <= 1'b0;
    end
  end

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_ev <= '0;
    end else begin
      cnt_ev <= '0;
      if (frame_end && !frame_control) begin
        cnt_ev.inc[CNT_TX_FRAMES] <= 1'b1;
        cnt_ev.tx_bytes <= byte_count + COUNT_W'(gen_bytes) + COUNT_W'(FCS_BYTES);
      end
      if (error_end || suspend_discard) begin
        cnt_ev.inc[CNT_TX_UNDERRUN] <= 1'b1;
      end
    end
  end

  // slot 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot0_kind <= SLOT_IDLE;
    end else begin
      slot0_kind <= gen_kind;
    end
  end

  always_ff @(posedge clk) begin
    slot0_raw   <= gen_data;
    slot0_mask  <= gen_mask;
    slot0_bytes <= gen_bytes;
    slot0_last  <= gen_last;
    slot0_mcrc  <= gen_mcrc;
    slot0_half  <= start_half;
    slot0_stamp <= starting && tx.meta.edit.ts_request;
    slot0_tag   <= tx.meta.edit.ts_tag;
  end

  assign slot0_data = mask_bytes(slot0_raw, slot0_mask);

  // slot 1, FCS
  nt_crc32 #(
      .BYTES(8)
  ) u_crc_full (
      .crc_in (crc),
      .data   (slot0_data),
      .crc_out(crc_full)
  );

  nt_crc32_tail u_crc_tail (
      .crc_in (crc),
      .data   (slot0_data),
      .bytes  (slot0_bytes),
      .crc_out(crc_last)
  );

  // a cut slot carries no data, and the tail CRC has no zero-byte length
  assign fcs = (slot0_bytes == 4'd0 ? ~crc : ~crc_last) ^ (slot0_mcrc ? MCRC_XOR : 32'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc <= '1;
    end else if (slot0_kind == SLOT_PREAMBLE) begin
      crc <= '1;
    end else if (slot0_kind == SLOT_DATA && !slot0_last) begin
      crc <= crc_full;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot1_kind <= SLOT_IDLE;
    end else begin
      slot1_kind <= slot0_kind;
    end
  end

  always_ff @(posedge clk) begin
    slot1_data  <= slot0_data;
    slot1_bytes <= slot0_bytes;
    slot1_last  <= slot0_last;
    slot1_half  <= slot0_half;
    slot1_stamp <= slot0_stamp;
    slot1_tag   <= slot0_tag;
    slot1_fcs   <= fcs;
  end

  // slot 2, FCS and terminate placed after the last byte
  always_comb begin
    tail_data = {{8{CHAR_IDLE}}, {8{CHAR_IDLE}}};
    tail_ctrl = '1;
    for (int index = 0; index < 16; index++) begin
      if (index < 32'(slot1_bytes)) begin
        tail_data[8*index+:8] = (index < 8) ? slot1_data[8*(index%8)+:8] : 8'h00;
        tail_ctrl[index] = 1'b0;
      end else if (index < 32'(slot1_bytes) + FCS_BYTES) begin
        tail_data[8*index+:8] = slot1_fcs[8*((index-32'(slot1_bytes))%4)+:8];
        tail_ctrl[index] = 1'b0;
      end else if (index == 32'(slot1_bytes) + FCS_BYTES) begin
        tail_data[8*index+:8] = CHAR_TERMINATE;
      end
    end
  end

  always_comb begin
    frame_word   = IDLE_WORD;
    frame_ctrl   = '1;
    frame_halves = 2'b00;
    case (slot1_kind)
      SLOT_PREAMBLE, SLOT_RESUME: begin
        frame_word   = slot1_data;
        frame_ctrl   = 8'h01;
        frame_halves = 2'b11;
      end
      SLOT_DATA: begin
        frame_halves = 2'b11;
        if (slot1_last) begin
          frame_word = tail_data[63:0];
          frame_ctrl = tail_ctrl[7:0];
        end else begin
          frame_word = slot1_data;
          frame_ctrl = '0;
        end
      end
      SLOT_ERROR: begin
        frame_word   = {{6{CHAR_IDLE}}, CHAR_TERMINATE, CHAR_ERROR};
        frame_halves = 2'b01;
      end
      default: begin
        if (spill_pending) begin
          frame_word   = spill_data;
          frame_ctrl   = spill_ctrl;
          frame_halves = {spill_high, 1'b1};
        end else if (local_fault) begin
          frame_word = REMOTE_FAULT_WORD;
          frame_ctrl = REMOTE_FAULT_CTRL;
        end
      end
    endcase
  end

  // the generator leaves the slot after a last slot of four or more bytes free for the spill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_pending <= 1'b0;
    end else begin
      spill_pending <= slot1_kind == SLOT_DATA && slot1_last && slot1_bytes >= 4'd4;
    end
  end

  always_ff @(posedge clk) begin
    spill_data <= tail_data[127:64];
    spill_ctrl <= tail_ctrl[15:8];
    spill_high <= slot1_bytes == 4'd8;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot2_halves <= '0;
      slot2_preamble <= 1'b0;
      slot2_begin <= 1'b0;
      slot2_word <= IDLE_WORD;
      slot2_ctrl <= '1;
    end else begin
      slot2_halves <= frame_halves;
      slot2_preamble <= slot1_kind == SLOT_PREAMBLE;
      slot2_begin <= slot1_kind == SLOT_PREAMBLE || slot1_kind == SLOT_RESUME;
      slot2_word <= frame_word;
      slot2_ctrl <= frame_ctrl;
    end
  end

  always_ff @(posedge clk) begin
    slot2_half  <= slot1_half;
    slot2_stamp <= slot1_stamp;
    slot2_tag   <= slot1_tag;
  end

  // line, frames starting in lane 4 are shifted by half a word
  assign shift_half = slot2_begin ? slot2_half : line_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_half <= 1'b0;
      prev_high_word <= IDLE_WORD[31:0];
      prev_high_ctrl <= '1;
      prev_high_frame <= 1'b0;
      line_txd <= IDLE_WORD;
      line_txc <= '1;
      on_line <= 1'b0;
    end else begin
      line_half <= shift_half;
      prev_high_word <= slot2_word[63:32];
      prev_high_ctrl <= slot2_ctrl[7:4];
      prev_high_frame <= slot2_halves[1];
      if (shift_half) begin
        line_txd <= {slot2_word[31:0], prev_high_word};
        line_txc <= {slot2_ctrl[3:0], prev_high_ctrl};
        on_line  <= slot2_halves[0] || prev_high_frame;
      end else begin
        line_txd <= slot2_word;
        line_txc <= slot2_ctrl;
        on_line  <= |slot2_halves;
      end
    end
  end

  // egress timestamp, taken when the start character is on the line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_delay <= '0;
      ts_valid <= 1'b0;
    end else begin
      stamp_delay <= {stamp_delay[STAMP_LATENCY-1:0], slot2_preamble && slot2_stamp};
      ts_valid <= stamp_delay[STAMP_LATENCY];
    end
  end

  always_ff @(posedge clk) begin
    stamp_tag[0] <= slot2_tag;
    for (int stage = 1; stage <= STAMP_LATENCY; stage++) begin
      stamp_tag[stage] <= stamp_tag[stage-1];
    end
    if (stamp_delay[STAMP_LATENCY]) begin
      ts <= stamp_time;
      ts_tag <= stamp_tag[STAMP_LATENCY];
    end
  end

endmodule
