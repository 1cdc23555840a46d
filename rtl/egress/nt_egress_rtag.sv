module nt_egress_rtag
  import nt_pkg::*;
#(
    parameter int DEST_PORT = 0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            withdraw,
    // from the VLAN editor
    input  logic            in_valid,
    output logic            in_ready,
    input  logic     [63:0] in_data,
    input  logic     [ 7:0] in_keep,
    input  logic            in_sop,
    input  logic            in_eop,
    input  tx_meta_t        in_meta,
    // to the MAC
    output logic            out_valid,
    input  logic            out_ready,
    output logic     [63:0] out_data,
    output logic     [ 7:0] out_keep,
    output logic            out_sop,
    output logic            out_eop,
    output tx_meta_t        out_meta
);

  localparam logic [15:0] RTAG_TYPE = 16'hF1C1;
  localparam logic [15:0] CTAG_TPID = 16'h8100;
  localparam logic [15:0] STAG_TPID = 16'h88A8;
  localparam int RTAG_BYTES = 6;

  typedef logic [7:0][7:0] beat_t;

  // where the frame stands against its R-TAG, by the beat that arrives next
  typedef enum logic [2:0] {
    AT_HEAD       = 3'd0,
    AT_LOOK       = 3'd1,
    AT_LOOK_THIRD = 3'd2,
    AT_TAG_TAIL   = 3'd3,
    AT_SHIFTED    = 3'd4,
    AT_SEQ_NEXT   = 3'd5,
    AT_DONE       = 3'd6
  } place_e;

  function automatic logic is_tpid(input logic [7:0] high, input logic [7:0] low);
    return {high, low} == CTAG_TPID || {high, low} == STAG_TPID;
  endfunction

  function automatic logic is_rtag(input logic [7:0] high, input logic [7:0] low);
    return {high, low} == RTAG_TYPE;
  endfunction

  function automatic logic [3:0] byte_count(input logic [7:0] keep);
    logic [3:0] count;
    count = '0;
    for (int lane = 0; lane < 8; lane++) begin
      count = count + 4'(keep[lane]);
    end
    return count;
  endfunction

  function automatic logic [7:0] keep_of(input logic [3:0] count);
    return 8'hFF >> (4'd8 - count);
  endfunction

  beat_t cur;
  beat_t prev;
  logic take;
  logic flush_pending;
  logic lag;
  logic insert;
  logic deep;
  place_e place;
  logic [7:0] seq_high;
  logic [7:0] seq_low;

  assign cur  = in_data;
  assign take = in_valid && in_ready;

  // frame mode from the sop beat; a tag pushed by the editor puts one more tag ahead
  logic pass;
  logic mode_insert;
  logic mode_strip;
  logic mode_deep;

  assign pass = DEST_PORT == HOST_PORT || in_meta.edit.no_edit;
  assign mode_insert = !pass && in_meta.edit.rtag_insert[DEST_PORT];
  assign mode_strip = !pass && !mode_insert && in_meta.edit.rtag_strip[DEST_PORT];
  assign mode_deep = !pass && !in_meta.edit.tagged_in && !in_meta.edit.untagged[DEST_PORT];

  // the length handed on follows the R-TAG the parser found, known at sop
  tx_meta_t meta;
  logic     grow;
  logic     shrink;
  logic     frame_grow;
  logic     frame_shrink;

  assign grow   = in_sop ? mode_insert && !in_meta.edit.rtag_in : frame_grow;
  assign shrink = in_sop ? mode_strip && in_meta.edit.rtag_in : frame_shrink;

  always_comb begin
    meta = in_meta;
    if (grow) begin
      meta.length = in_meta.length + LEN_W'(RTAG_BYTES);
      meta.edit.ptp_offset = in_meta.edit.ptp_offset + LEN_W'(RTAG_BYTES);
    end else if (shrink) begin
      meta.length = in_meta.length - LEN_W'(RTAG_BYTES);
      meta.edit.ptp_offset = in_meta.edit.ptp_offset - LEN_W'(RTAG_BYTES);
    end
  end

  always_ff @(posedge clk) begin
    if (take && in_sop) begin
      frame_grow   <= grow;
      frame_shrink <= shrink;
    end
  end

  // decisions for the arriving beat
  logic emit;
  beat_t emit_data;
  logic [3:0] emit_bytes;
  logic emit_sop;
  logic emit_eop;
  logic need_flush;
  beat_t flush_data;
  logic [3:0] flush_bytes;
  place_e place_next;
  logic [3:0] in_bytes;

  assign in_bytes = in_eop ? byte_count(in_keep) : 4'd8;

  // the beat leaves in the cycle it arrives, so the stage adds no register to the stream
  assign in_ready = !flush_pending && (out_ready || !emit);

  always_comb begin
    emit = 1'b1;
    emit_data = cur;
    emit_bytes = in_bytes;
    emit_sop = in_sop;
    emit_eop = in_eop;
    need_flush = 1'b0;
    flush_data = '0;
    flush_bytes = '0;
    place_next = place;

    if (in_sop) begin
      // a frame to be stripped offers its sop with its next beat
      emit = !mode_strip;
      place_next = AT_HEAD;
    end else if (!lag) begin
      // insert or rewrite: out beat k leaves with in beat k
      if (insert) begin
        case (place)
          AT_HEAD: begin
            if (is_tpid(cur[4], cur[5])) begin
              place_next = AT_LOOK;
            end else if (is_rtag(cur[4], cur[5])) begin
              place_next = AT_SEQ_NEXT;
            end else begin
              emit_data = {
                8'h00, 8'h00, RTAG_TYPE[7:0], RTAG_TYPE[15:8], cur[3], cur[2], cur[1], cur[0]
              };
              place_next = AT_TAG_TAIL;
            end
          end
          // the low lanes end the tag stack after the second tag, or after a third one
          AT_LOOK, AT_LOOK_THIRD: begin
            if (place == AT_LOOK_THIRD || !is_tpid(cur[0], cur[1])) begin
              if (is_rtag(cur[0], cur[1])) begin
                emit_data[4] = seq_high;
                emit_data[5] = seq_low;
                place_next   = AT_DONE;
              end else begin
                emit_data = {
                  cur[1], cur[0], seq_low, seq_high, 8'h00, 8'h00, RTAG_TYPE[7:0], RTAG_TYPE[15:8]
                };
                place_next = AT_SHIFTED;
              end
            end else if (deep && is_tpid(cur[4], cur[5])) begin
              place_next = AT_LOOK_THIRD;
            end else if (is_rtag(cur[4], cur[5])) begin
              place_next = AT_SEQ_NEXT;
            end else begin
              emit_data = {
                8'h00, 8'h00, RTAG_TYPE[7:0], RTAG_TYPE[15:8], cur[3], cur[2], cur[1], cur[0]
              };
              place_next = AT_TAG_TAIL;
            end
          end
          AT_TAG_TAIL: begin
            emit_data  = {cur[1], cur[0], prev[7], prev[6], prev[5], prev[4], seq_low, seq_high};
            place_next = AT_SHIFTED;
          end
          AT_SHIFTED: begin
            emit_data = {cur[1], cur[0], prev[7], prev[6], prev[5], prev[4], prev[3], prev[2]};
          end
          AT_SEQ_NEXT: begin
            emit_data[0] = seq_high;
            emit_data[1] = seq_low;
            place_next   = AT_DONE;
          end
          default: begin
          end
        endcase

        // six more octets: the tail spills into one more beat when over two octets are left
        if (in_eop && place == AT_SHIFTED) begin
          emit_bytes = in_bytes > 4'd2 ? 4'd8 : in_bytes + 4'd6;
          emit_eop = in_bytes <= 4'd2;
          need_flush = in_bytes > 4'd2;
          flush_data = {16'h0000, cur[7], cur[6], cur[5], cur[4], cur[3], cur[2]};
          flush_bytes = in_bytes - 4'd2;
        end
      end
    end else begin
      // strip: out beat k leaves with in beat k + 1
      emit_data  = prev;
      emit_bytes = 4'd8;
      emit_sop   = place == AT_HEAD;
      emit_eop   = 1'b0;
      case (place)
        AT_HEAD: begin
          if (is_tpid(cur[4], cur[5])) begin
            place_next = AT_LOOK;
          end else if (is_rtag(cur[4], cur[5])) begin
            place_next = AT_TAG_TAIL;
          end else begin
            place_next = AT_DONE;
          end
        end
        AT_LOOK, AT_LOOK_THIRD: begin
          if (place == AT_LOOK_THIRD || !is_tpid(cur[0], cur[1])) begin
            place_next = is_rtag(cur[0], cur[1]) ? AT_SHIFTED : AT_DONE;
          end else if (deep && is_tpid(cur[4], cur[5])) begin
            place_next = AT_LOOK_THIRD;
          end else begin
            place_next = is_rtag(cur[4], cur[5]) ? AT_TAG_TAIL : AT_DONE;
          end
        end
        AT_TAG_TAIL: begin
          emit_data  = {cur[5], cur[4], cur[3], cur[2], prev[3], prev[2], prev[1], prev[0]};
          place_next = AT_SHIFTED;
        end
        AT_SHIFTED: begin
          emit_data = {cur[5], cur[4], cur[3], cur[2], cur[1], cur[0], prev[7], prev[6]};
        end
        default: begin
        end
      endcase

      // the held beat and what is left of the last one
      if (in_eop && place == AT_SHIFTED) begin
        emit_bytes = in_bytes > 4'd6 ? 4'd8 : in_bytes + 4'd2;
        emit_eop = in_bytes <= 4'd6;
        need_flush = in_bytes > 4'd6;
        flush_data = {48'h0, cur[7], cur[6]};
        flush_bytes = in_bytes - 4'd6;
      end else if (in_eop) begin
        need_flush  = 1'b1;
        flush_data  = cur;
        flush_bytes = in_bytes;
      end
    end
  end

  // frame state, cleared when the frame is handed back
  always_ff @(posedge clk) begin
    if (!rst_n || withdraw) begin
      place <= AT_HEAD;
      lag <= 1'b0;
      insert <= 1'b0;
      deep <= 1'b0;
      flush_pending <= 1'b0;
    end else begin
      if (take) begin
        if (in_sop) begin
          lag <= mode_strip;
          insert <= mode_insert;
          deep <= mode_deep;
        end
        place <= place_next;
        flush_pending <= need_flush;
      end else if (flush_pending && out_ready) begin
        flush_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      prev <= cur;
      if (in_sop) begin
        seq_high <= in_meta.edit.seq_num[15:8];
        seq_low  <= in_meta.edit.seq_num[7:0];
      end
    end
  end

  // output: the held tail or the arriving beat
  beat_t          flush_hold;
  logic     [3:0] flush_hold_bytes;
  tx_meta_t       flush_meta;

  always_ff @(posedge clk) begin
    if (take && need_flush) begin
      flush_hold <= flush_data;
      flush_hold_bytes <= flush_bytes;
      flush_meta <= meta;
    end
  end

  always_comb begin
    out_valid = flush_pending || in_valid && emit;
    for (int lane = 0; lane < 8; lane++) begin
      if (flush_pending) begin
        out_data[8*lane+:8] = 4'(lane) < flush_hold_bytes ? flush_hold[lane] : 8'h00;
      end else begin
        out_data[8*lane+:8] = 4'(lane) < emit_bytes ? emit_data[lane] : 8'h00;
      end
    end
    if (flush_pending) begin
      out_keep = keep_of(flush_hold_bytes);
      out_sop  = 1'b0;
      out_eop  = 1'b1;
      out_meta = flush_meta;
    end else begin
      out_keep = emit_eop ? keep_of(emit_bytes) : 8'hFF;
      out_sop  = emit_sop;
      out_eop  = emit_eop;
      out_meta = meta;
    end
  end

endmodule
