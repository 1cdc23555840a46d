module nt_mac_rx
  import nt_pkg::*;
  import nt_mm_pkg::*;
  import nt_mac_pkg::*;
#(
    parameter bit PREEMPTABLE = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_done,
    input  logic           [     63:0] gmii_rxd,
    input  logic           [      7:0] gmii_rxc,
    input  ptp_time_t                  stamp_time,
    input  elapsed_t                   stamp_elapsed,
    input  logic                       rx_enable,
    input  logic           [LEN_W-1:0] max_frame,
    input  logic                       merge_enable,
           nt_rx_if.source             rx,
    output logic                       local_fault,
    output logic                       remote_fault,
    output port_cnt_ev_t               cnt_ev
);

  localparam int COUNT_W = LEN_W + 1;
  localparam int BEAT_COUNT_W = LEN_W - 2;
  localparam int FAULT_TIMER_W = $clog2(FAULT_HOLD_CYCLES);

  // a fragment of fewer frame bytes than the standard's smallest, mCRC included, is dropped
  localparam int MIN_FRAGMENT_WORDS = 8;

  // line bytes of an mPacket, residue included, before its first output word is confirmed
  localparam int FILL_W = 5;
  localparam int FILL_READY = 5;
  localparam int FILL_FULL = 16;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_PREAMBLE_HIGH,
    RX_DATA,
    RX_DISCARD
  } rx_state_e;

  // input register and lane decode
  logic      [             63:0] in_data;
  logic      [              7:0] in_end;
  logic      [              7:0] in_error;
  logic      [              7:0] in_terminate;
  logic                          in_start_low;
  logic                          in_start_high;
  logic                          in_preamble_low_ok;
  logic                          in_preamble_high_ok;
  logic                          in_preamble_tail_ok;
  logic                          in_local_fault;
  logic                          in_remote_fault;
  logic                          in_init_done;
  logic                          in_lead_low_ok;
  logic                          in_lead_tail_ok;
  smd_t                          in_smd_low;
  smd_t                          in_smd_tail;

  // frame decode
  rx_state_e                     state;
  logic                          lane_high;
  logic                          armed;
  logic      [             31:0] prev_high;
  logic      [             63:0] prev_data;
  logic      [             31:0] prev2_high;
  logic      [      COUNT_W-1:0] byte_count;
  logic                          preamble_err;
  logic                          code_err;
  logic      [              7:0] end_mask;
  logic                          end_found;
  logic      [              2:0] end_lane;
  logic      [              7:0] before_end;
  logic      [             63:0] aligned;
  logic      [            127:0] fcs_window;
  logic                          accept_start;
  smd_t                          smd;
  logic                          smd_known;
  logic                          smd_mine;
  logic                          smd_reject;
  logic                          smd_resumes;
  logic      [              2:0] start_residue;
  logic      [              2:0] shift_low;
  logic      [              2:0] shift_high;

  // output word placement: the shift of the output words in the line window, the bytes before
  // the first one is confirmed, and the residue of the last fragment
  logic      [              2:0] out_shift;
  logic      [              7:0] out_shift_mask;
  logic      [       FILL_W-1:0] out_fill;
  logic      [              7:0] out_first_mask;
  logic      [              2:0] tail_count;
  logic      [              3:0] fragment_words;
  logic      [              2:0] last_count;
  logic                          out_ready;
  logic                          out_take;
  logic                          out_hold;
  logic      [            159:0] window;
  logic      [             63:0] out_word;
  logic      [             63:0] out_merged;

  // decode to assembly
  logic                          dec_data;
  logic                          dec_cut;
  logic                          dec_end;
  logic                          dec_empty;
  logic      [              3:0] dec_end_pos;
  logic      [      COUNT_W-1:0] dec_total;
  logic      [             31:0] dec_fcs;
  rx_err_e                       dec_err;
  logic      [             63:0] dec_word;
  logic                          dec_begin;
  logic                          dec_begin_q;
  smd_t                          dec_smd_q;
  logic                          dec_clear;
  logic                          dec_clear_q;
  logic                          dec_short;
  logic                          dec_short_q;
  logic                          last_held_q;
  logic      [              3:0] last_bytes_q;
  logic      [             63:0] last_word_held;
  logic      [             63:0] last_word;
  logic      [             63:0] residue;

  logic                          dec_data_q;
  logic                          dec_cut_q;
  logic                          dec_end_q;
  logic                          dec_empty_q;
  logic      [              3:0] dec_end_pos_q;
  logic      [      COUNT_W-1:0] dec_total_q;
  logic      [             31:0] dec_fcs_q;
  rx_err_e                       dec_err_q;
  logic      [             63:0] dec_word_q;

  // assembly
  logic      [             63:0] held;
  logic                          crc_word;
  logic      [ BEAT_COUNT_W-1:0] beat_count;
  logic      [             31:0] crc;
  logic      [             31:0] crc_full;
  logic      [             31:0] crc_tail;
  logic                          next_ends_short;
  logic                          tail_in_held;
  logic      [             63:0] tail_word;
  logic      [              3:0] tail_bytes;
  logic                          fcs_ok;
  logic                          emit;
  logic                          emit_eop;
  logic      [             63:0] emit_data;
  logic      [              3:0] emit_bytes;
  rx_err_e                       emit_err;
  logic      [      COUNT_W-1:0] emit_total;
  logic                          stamp_pending;
  ptp_time_t                     stamp_time_q;
  elapsed_t                      stamp_elapsed_q;

  // reassembly of preemptable frames
  logic                          merge_rx;
  logic                          assembly_open;
  logic                          assembly_skip;
  logic                          assembly_continued;
  logic      [              1:0] assembly_frame_count;
  logic      [              1:0] assembly_next_fragment;
  logic                          mcrc_ok;
  logic                          begin_start;
  logic                          begin_continue;
  logic                          begin_reject;
  logic                          fragment_tail;
  logic                          fragment_end;
  logic                          fragment_short;
  logic                          abort;
  logic                          abort_fault;
  logic                          abort_disable;

  logic      [FAULT_TIMER_W-1:0] fault_timer;

  function automatic logic [7:0] keep_of(input logic [3:0] bytes);
    return 8'((9'd1 << bytes) - 9'd1);
  endfunction

  // lane decode
  always_ff @(posedge clk) begin
    in_data <= gmii_rxd;
    for (int lane = 0; lane < 8; lane++) begin
      in_end[lane] <= gmii_rxc[lane] && gmii_rxd[8*lane+:8] != CHAR_ERROR;
      in_error[lane] <= gmii_rxc[lane] && gmii_rxd[8*lane+:8] == CHAR_ERROR;
      in_terminate[lane] <= gmii_rxc[lane] && gmii_rxd[8*lane+:8] == CHAR_TERMINATE;
    end
    in_start_low <= gmii_rxc[0] && gmii_rxd[7:0] == CHAR_START;
    in_start_high <= gmii_rxc[4] && gmii_rxd[39:32] == CHAR_START;
    in_preamble_low_ok <= gmii_rxc[7:1] == '0 && gmii_rxd[63:8] == PREAMBLE_WORD[63:8];
    in_preamble_high_ok <= gmii_rxc[7:5] == '0 && gmii_rxd[63:40] == PREAMBLE_WORD[31:8];
    in_preamble_tail_ok <= gmii_rxc[3:0] == '0 && gmii_rxd[31:0] == PREAMBLE_WORD[63:32];
    in_local_fault <= (gmii_rxc[3:0] == 4'b0001
        && gmii_rxd[31:0] == {SEQ_LOCAL_FAULT, 16'h0000, CHAR_SEQUENCE})
        || (gmii_rxc[7:4] == 4'b0001
        && gmii_rxd[63:32] == {SEQ_LOCAL_FAULT, 16'h0000, CHAR_SEQUENCE});
    in_remote_fault <= (gmii_rxc[3:0] == 4'b0001
        && gmii_rxd[31:0] == {SEQ_REMOTE_FAULT, 16'h0000, CHAR_SEQUENCE})
        || (gmii_rxc[7:4] == 4'b0001
        && gmii_rxd[63:32] == {SEQ_REMOTE_FAULT, 16'h0000, CHAR_SEQUENCE});
    in_lead_low_ok <= gmii_rxc[7:1] == '0 && gmii_rxd[47:8] == PREAMBLE_WORD[47:8];
    in_lead_tail_ok <= gmii_rxc[3:0] == '0 && gmii_rxd[15:0] == PREAMBLE_WORD[47:32];
    in_smd_low <= smd_decode(gmii_rxd[55:48], gmii_rxd[63:56]);
    in_smd_tail <= smd_decode(gmii_rxd[23:16], gmii_rxd[31:24]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_init_done <= 1'b0;
    end else begin
      in_init_done <= init_done;
    end
  end

  // first control character that ends the frame
  always_comb begin
    case (state)
      RX_IDLE: end_mask = in_end & (in_start_low ? 8'hFE : 8'hE0);
      default: end_mask = in_end;
    endcase
    end_found = |end_mask;
    end_lane  = '0;
    for (int lane = 7; lane >= 0; lane--) begin
      if (end_mask[lane]) begin
        end_lane = 3'(lane);
      end
    end
    before_end = end_found ? keep_of({1'b0, end_lane}) : 8'hFF;
  end

  assign merge_rx = PREEMPTABLE && merge_enable;

  // The preemptable MAC takes start and continuation mPackets only, and the express MAC takes
  // frames with the SFD. With the sublayer off every frame is express.
  assign accept_start = (armed || in_init_done) && rx_enable && (in_start_low || in_start_high)
      && (!PREEMPTABLE || merge_enable);
  assign smd = state == RX_IDLE ? in_smd_low : in_smd_tail;
  assign smd_known = smd.kind != SMD_KIND_UNKNOWN;
  always_comb begin
    if (PREEMPTABLE) begin
      smd_mine = merge_enable && (smd.kind == SMD_KIND_START || smd.kind == SMD_KIND_CONTINUE);
    end else if (!merge_enable) begin
      smd_mine = 1'b1;
    end else begin
      smd_mine = smd.kind == SMD_KIND_EXPRESS;
    end
  end
  assign smd_reject = !PREEMPTABLE && merge_enable && !smd_known
      && ((state == RX_IDLE && accept_start && in_start_low && !end_found)
      || (state == RX_PREAMBLE_HIGH && !end_found));
  assign dec_begin = merge_rx && smd_mine
      && ((state == RX_IDLE && accept_start && in_start_low && !end_found)
      || (state == RX_PREAMBLE_HIGH && !end_found));
  assign aligned = lane_high ? {in_data[31:0], prev_high} : in_data;
  assign fcs_window = {in_data, prev_data};

  // A continuation's output words carry on where the last fragment's bytes stopped, so its
  // data is placed after the residue that fragment left.
  assign smd_resumes = merge_rx && smd.kind == SMD_KIND_CONTINUE;
  assign start_residue = smd_resumes ? tail_count : 3'd0;
  assign shift_low = 3'd4 - start_residue;
  assign shift_high = 3'd0 - start_residue;
  assign dec_clear = ((state == RX_IDLE && accept_start && in_start_low && !end_found)
      || (state == RX_PREAMBLE_HIGH && !end_found)) && (!merge_rx || smd.kind == SMD_KIND_START);

  // frame decode
  always_comb begin
    dec_data = 1'b0;
    dec_cut = 1'b0;
    dec_end = 1'b0;
    dec_empty = 1'b0;
    dec_end_pos = lane_high ? 4'(end_lane) + 4'd4 : 4'(end_lane);
    dec_total = '0;
    dec_fcs = fcs_window[8*end_lane+32+:32];
    dec_word = aligned;
    dec_err = RX_OK;
    dec_short = fragment_words < 4'(MIN_FRAGMENT_WORDS - 1)
        || (fragment_words == 4'(MIN_FRAGMENT_WORDS - 1) && dec_end_pos < 4'd8);
    case (state)
      RX_IDLE: begin
        if (accept_start && end_found && !PREEMPTABLE) begin
          dec_end   = 1'b1;
          dec_empty = 1'b1;
          dec_err   = RX_PREAMBLE;
        end
      end
      RX_PREAMBLE_HIGH: begin
        if (end_found && !PREEMPTABLE) begin
          dec_end   = 1'b1;
          dec_empty = 1'b1;
          dec_total = (end_lane >= 3'd4) ? COUNT_W'(end_lane - 3'd4) : '0;
          if (preamble_err || !in_preamble_tail_ok) begin
            dec_err = RX_PREAMBLE;
          end else if (code_err || |(in_error & before_end) || !in_terminate[end_lane]) begin
            dec_err = RX_CODE;
          end else begin
            dec_err = RX_RUNT;
          end
        end
      end
      RX_DATA: begin
        if (end_found) begin
          dec_end   = 1'b1;
          dec_total = byte_count + COUNT_W'(dec_end_pos);
          dec_empty = dec_total <= COUNT_W'(FCS_BYTES);
          if (preamble_err) begin
            dec_err = RX_PREAMBLE;
          end else if (code_err || |(in_error & before_end) || !in_terminate[end_lane]) begin
            dec_err = RX_CODE;
          end else if (dec_total > COUNT_W'(max_frame)) begin
            dec_err = RX_OVERSIZE;
          end else if (dec_total < COUNT_W'(MIN_FRAME)) begin
            dec_err = RX_RUNT;
          end
        end else if (byte_count + COUNT_W'(WORD_BYTES) > COUNT_W'(max_frame)) begin
          dec_cut = 1'b1;
          if (preamble_err) begin
            dec_err = RX_PREAMBLE;
          end else if (code_err || |in_error) begin
            dec_err = RX_CODE;
          end else begin
            dec_err = RX_OVERSIZE;
          end
        end else begin
          dec_data = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    prev_high  <= in_data[63:32];
    prev_data  <= in_data;
    prev2_high <= prev_data[63:32];
  end

  // Output words. Each cycle offers the word whose fifth byte after it lies in the input
  // register, at a fixed byte shift of the last 20 line bytes, and it is taken when no ending
  // character comes before that byte. Otherwise it holds the end of the mPacket and is kept a
  // cycle for the eop beat, where the FCS check is known.
  assign window   = {in_data, prev_data, prev2_high};
  assign out_word = window[8*out_shift+:64];

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      out_merged[8*lane+:8] = out_first_mask[lane] ? residue[8*lane+:8] : out_word[8*lane+:8];
    end
  end

  assign out_ready  = state == RX_DATA && out_fill >= FILL_W'(FILL_READY);
  assign out_take   = out_ready && !(|(in_end & out_shift_mask));
  assign out_hold   = state == RX_DATA && |(in_end & out_shift_mask);
  assign last_count = end_lane - out_shift;

  always_ff @(posedge clk) begin
    if (out_hold) begin
      last_word_held <= out_merged;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RX_IDLE;
      armed <= 1'b0;
      lane_high <= 1'b0;
      byte_count <= '0;
      preamble_err <= 1'b0;
      code_err <= 1'b0;
      out_shift <= '0;
      out_shift_mask <= '0;
      out_fill <= '0;
      out_first_mask <= '0;
      tail_count <= '0;
      fragment_words <= '0;
    end else begin
      if (in_init_done) begin
        armed <= 1'b1;
      end
      if (out_take || out_hold) begin
        out_first_mask <= '0;
      end
      case (state)
        RX_IDLE: begin
          if (accept_start && !end_found) begin
            if (!merge_rx || (in_start_low && smd.kind == SMD_KIND_START)) begin
              byte_count <= '0;
            end
            code_err <= 1'b0;
            fragment_words <= '0;
            if (in_start_low) begin
              state <= smd_mine ? RX_DATA : RX_DISCARD;
              lane_high <= 1'b0;
              preamble_err <= merge_enable ? !in_lead_low_ok : !in_preamble_low_ok;
              out_shift <= shift_low;
              out_shift_mask <= keep_of({1'b0, shift_low} + 4'd1);
              out_fill <= FILL_W'(start_residue);
              out_first_mask <= keep_of({1'b0, start_residue});
            end else begin
              state <= RX_PREAMBLE_HIGH;
              lane_high <= 1'b1;
              preamble_err <= !in_preamble_high_ok;
            end
          end
        end
        RX_PREAMBLE_HIGH: begin
          if (end_found) begin
            state <= RX_IDLE;
          end else begin
            state <= smd_mine ? RX_DATA : RX_DISCARD;
            preamble_err <= preamble_err
                || (merge_enable ? !in_lead_tail_ok : !in_preamble_tail_ok);
            code_err <= |in_error[7:4];
            if (merge_rx && smd.kind == SMD_KIND_START) begin
              byte_count <= '0;
            end
            out_shift <= shift_high;
            out_shift_mask <= keep_of({1'b0, shift_high} + 4'd1);
            out_fill <= FILL_W'(4) + FILL_W'(start_residue);
            out_first_mask <= keep_of({1'b0, start_residue});
          end
        end
        RX_DATA: begin
          if (end_found) begin
            state <= RX_IDLE;
            tail_count <= last_count;
            if (merge_rx) begin
              byte_count <= byte_count + COUNT_W'(dec_end_pos) - COUNT_W'(FCS_BYTES);
            end
          end else if (dec_cut) begin
            state <= RX_DISCARD;
          end else begin
            byte_count <= byte_count + COUNT_W'(WORD_BYTES);
            code_err   <= code_err || |in_error;
            if (out_fill < FILL_W'(FILL_FULL)) begin
              out_fill <= out_fill + FILL_W'(WORD_BYTES);
            end
            if (fragment_words < 4'(MIN_FRAGMENT_WORDS)) begin
              fragment_words <= fragment_words + 1'b1;
            end
          end
        end
        default: begin
          if (end_found) begin
            state <= RX_IDLE;
          end
        end
      endcase
    end
  end

  // decode register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_data_q <= 1'b0;
      dec_cut_q <= 1'b0;
      dec_end_q <= 1'b0;
      dec_begin_q <= 1'b0;
      dec_clear_q <= 1'b0;
      stamp_pending <= 1'b0;
    end else begin
      dec_data_q <= dec_data;
      dec_cut_q <= dec_cut;
      dec_end_q <= dec_end;
      dec_begin_q <= dec_begin;
      dec_clear_q <= dec_clear;
      stamp_pending <= state == RX_IDLE && accept_start;
    end
  end

  always_ff @(posedge clk) begin
    dec_empty_q <= dec_empty;
    dec_end_pos_q <= dec_end_pos;
    dec_total_q <= dec_total;
    dec_fcs_q <= dec_fcs;
    dec_err_q <= dec_err;
    dec_word_q <= dec_word;
    dec_smd_q <= smd;
    dec_short_q <= dec_short;
    last_held_q <= out_hold;
    last_bytes_q <= last_count == 3'd0 ? 4'd8 : {1'b0, last_count};
  end

  // The CRC runs over the words of each mPacket as it is aligned by its start lane. A full word
  // is held back when the next word ends the mPacket within its first four bytes, because the
  // FCS then reaches into it and it becomes the tail one cycle later.
  assign next_ends_short = state == RX_DATA && (lane_high ? in_end[0] : |in_end[4:0]);

  assign tail_in_held = dec_end_pos_q <= 4'd4;
  assign tail_word = tail_in_held ? held : dec_word_q;
  assign tail_bytes = tail_in_held ? dec_end_pos_q + 4'd4 : dec_end_pos_q - 4'd4;

  nt_crc32 #(
      .BYTES(8)
  ) u_crc_full (
      .crc_in (crc),
      .data   (dec_word_q),
      .crc_out(crc_full)
  );

  nt_crc32_tail u_crc_tail (
      .crc_in (crc),
      .data   (tail_word),
      .bytes  (tail_bytes),
      .crc_out(crc_tail)
  );

  assign fcs_ok = tail_bytes inside {[4'd1 : 4'd8]} && ~crc_tail == dec_fcs_q;
  assign mcrc_ok = tail_bytes inside {[4'd1 : 4'd8]} && (~crc_tail ^ MCRC_XOR) == dec_fcs_q;

  // Start and continuation delimiters are checked here, not in the decode stage, because the
  // previous fragment's mCRC is only known in this stage.
  assign begin_start = dec_begin_q && dec_smd_q.kind == SMD_KIND_START;
  assign begin_continue = dec_begin_q && dec_smd_q.kind == SMD_KIND_CONTINUE && assembly_open
      && dec_smd_q.frame_count == assembly_frame_count && dec_smd_q.fragment_valid
      && dec_smd_q.fragment_count == assembly_next_fragment;
  assign begin_reject = dec_begin_q && dec_smd_q.kind == SMD_KIND_CONTINUE && !begin_continue;

  assign fragment_tail = PREEMPTABLE && dec_end_q && !assembly_skip && !dec_empty_q && mcrc_ok
      && dec_err_q inside {RX_OK, RX_RUNT};
  assign fragment_end = fragment_tail && merge_enable;

  // a fragment under the smallest the standard allows drops its frame, and so does a
  // continuation of that size whatever it ends with
  assign fragment_short = merge_rx && dec_end_q && !assembly_skip && dec_short_q
      && (fragment_tail || assembly_continued);
  assign abort_fault = merge_rx && assembly_open && !dec_begin_q && (local_fault || remote_fault);

  // With preemption cleared no frame can stay open across mPackets, so an open frame and a
  // fragment that ends with an mCRC are dropped like a reassembly error.
  assign abort_disable = PREEMPTABLE && !merge_enable
      && ((assembly_open && !dec_begin_q) || fragment_tail);
  assign abort = (assembly_open && (begin_start || begin_reject)) || abort_fault || abort_disable
      || fragment_short;

  // The last output word of an mPacket is the eop beat of a frame, a full beat of a fragment,
  // or the residue that the next continuation begins with.
  assign last_word = last_held_q ? last_word_held : out_merged;

  // beat assembly
  always_comb begin
    emit = 1'b0;
    emit_eop = 1'b0;
    emit_data = out_merged;
    emit_bytes = 4'd8;
    emit_err = dec_err_q;
    emit_total = dec_total_q;
    if (abort) begin
      emit = 1'b1;
      emit_eop = 1'b1;
      emit_data = '0;
      emit_bytes = 4'd1;
      emit_err = RX_ABORT;
    end else if (assembly_skip) begin
      emit = 1'b0;
    end else if (dec_end_q) begin
      if (dec_empty_q) begin
        emit = 1'b1;
        emit_eop = 1'b1;
        emit_data = '0;
        emit_bytes = 4'd1;
      end else if (fragment_end) begin
        emit = last_bytes_q == 4'd8;
        emit_data = last_word;
      end else begin
        emit = 1'b1;
        emit_eop = 1'b1;
        emit_data = last_word;
        emit_bytes = last_bytes_q;
        if (dec_err_q == RX_OK && !fcs_ok) begin
          emit_err = RX_FCS;
        end
      end
    end else if (dec_cut_q) begin
      emit = 1'b1;
      emit_eop = 1'b1;
    end else if (out_take && !begin_reject) begin
      emit = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_data_q && next_ends_short) begin
      held <= dec_word_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_end_q) begin
      residue <= last_word;
    end
  end

  // A frame's first mPacket restarts the CRC, and the tail of every mPacket is taken into it
  // whatever it ends with, so the register's select waits on no compare.
  assign crc_word = dec_data_q && !next_ends_short && !assembly_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc <= '1;
    end else if (dec_clear_q) begin
      crc <= '1;
    end else if (dec_end_q && !dec_empty_q) begin
      crc <= crc_tail;
    end else if (crc_word) begin
      crc <= crc_full;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (emit && emit_eop) begin
      beat_count <= '0;
    end else if (emit) begin
      beat_count <= beat_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assembly_open <= 1'b0;
      assembly_skip <= 1'b0;
      assembly_continued <= 1'b0;
      assembly_frame_count <= '0;
      assembly_next_fragment <= '0;
    end else if (!merge_rx) begin
      assembly_open <= 1'b0;
      if (dec_end_q || dec_cut_q) begin
        assembly_skip <= 1'b0;
      end
    end else begin
      if (begin_start) begin
        assembly_open <= 1'b0;
        assembly_continued <= 1'b0;
        assembly_frame_count <= dec_smd_q.frame_count;
        assembly_next_fragment <= '0;
      end else if (begin_continue) begin
        assembly_open <= 1'b0;
        assembly_continued <= 1'b1;
        assembly_next_fragment <= assembly_next_fragment + 1'b1;
      end else if (begin_reject) begin
        assembly_open <= 1'b0;
        assembly_skip <= 1'b1;
      end else if (abort_fault) begin
        assembly_open <= 1'b0;
      end else if (assembly_skip && (dec_end_q || dec_cut_q)) begin
        assembly_skip <= 1'b0;
      end else if (fragment_end) begin
        assembly_open <= !dec_short_q;
      end
    end
  end

  // receive stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx.valid <= 1'b0;
      rx.sop   <= 1'b0;
      rx.eop   <= 1'b0;
      cnt_ev   <= '0;
    end else begin
      rx.valid <= emit;
      rx.sop <= emit && beat_count == '0;
      rx.eop <= emit && emit_eop;
      cnt_ev <= '0;
      cnt_ev.inc[CNT_MM_SMD_ERR] <= smd_reject || (begin_reject && !assembly_open);
      cnt_ev.inc[CNT_MM_FRAG_RX] <= begin_continue;
      cnt_ev.inc[CNT_MM_ASSEMBLY_ERR] <= abort;
      if (emit && emit_eop) begin
        case (emit_err)
          RX_OK: begin
            cnt_ev.inc[CNT_RX_FRAMES] <= 1'b1;
            cnt_ev.inc[CNT_MM_ASSEMBLY_OK] <= assembly_continued;
            cnt_ev.rx_bytes <= emit_total;
          end
          RX_ABORT: ;
          RX_FCS: cnt_ev.inc[CNT_RX_FCS_ERR] <= 1'b1;
          RX_RUNT: cnt_ev.inc[CNT_RX_RUNT] <= 1'b1;
          RX_OVERSIZE: cnt_ev.inc[CNT_RX_OVERSIZE] <= 1'b1;
          RX_CODE: cnt_ev.inc[CNT_RX_CODE_ERR] <= 1'b1;
          default: cnt_ev.inc[CNT_RX_PREAMBLE] <= 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    rx.data <= emit_data;
    rx.keep <= emit_eop ? keep_of(emit_bytes) : 8'hFF;
    rx.status.err <= emit_eop ? emit_err : RX_OK;
    rx.status.length <= LEN_W'({beat_count, 3'b000}) + LEN_W'(emit_bytes);
  end

  assign rx.host = '0;

  // Ingress timestamp. The stamp of every start is kept, and the stream's copy changes only
  // with a sop beat, so a discarded mPacket or a continuation leaves the last frame's stamp.
  always_ff @(posedge clk) begin
    if (stamp_pending) begin
      stamp_time_q <= stamp_time;
      stamp_elapsed_q <= stamp_elapsed;
    end
  end

  always_ff @(posedge clk) begin
    if (emit && beat_count == '0) begin
      rx.ts <= stamp_pending ? stamp_time : stamp_time_q;
      rx.elapsed <= stamp_pending ? stamp_elapsed : stamp_elapsed_q;
    end
  end

  // link fault
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_fault  <= 1'b0;
      remote_fault <= 1'b0;
      fault_timer  <= '0;
    end else if (in_local_fault) begin
      local_fault  <= 1'b1;
      remote_fault <= 1'b0;
      fault_timer  <= '0;
    end else if (in_remote_fault) begin
      local_fault  <= 1'b0;
      remote_fault <= 1'b1;
      fault_timer  <= '0;
    end else if (local_fault || remote_fault) begin
      fault_timer <= fault_timer + 1'b1;
      if (fault_timer == '1) begin
        local_fault  <= 1'b0;
        remote_fault <= 1'b0;
      end
    end
  end

endmodule
