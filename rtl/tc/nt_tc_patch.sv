module nt_tc_patch
  import nt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
           nt_stream_if.sink        in,
           nt_stream_if.source      out,
    // the MAC starts the frame whose sop beat it sees on out
    input  logic                    mac_start,
    // elapsed count of the cycle in which that start character will be on the line
    input  elapsed_t                start_elapsed,
    input  logic             [31:0] tx_ts_offset,
    output logic                    no_update
);

  localparam int INDEX_W = LEN_W - 3;
  localparam int POS_W = 17;
  localparam int SCALED_W = 48;
  localparam int HALF_W = SCALED_W / 2;
  localparam int HIGH_W = SCALED_W - HALF_W;
  localparam int WINDOW = 16;
  localparam logic [15:0] MIN_MESSAGE = 16'd44;
  localparam int CORRECTION_END = 16;

  typedef logic [7:0][7:0] beat_t;
  typedef logic [WINDOW-1:0][7:0] window_t;

  // held beat, one ahead of the MAC
  logic                     hold_valid;
  beat_t                    hold_data;
  logic      [         7:0] hold_keep;
  logic                     hold_sop;
  logic                     hold_eop;
  logic                     hold_err;
  logic      [ INDEX_W-1:0] hold_index;

  logic                     take;
  logic                     load_sop;
  logic                     load_next;
  logic                     need_next;

  // frame plan, fixed at the start
  logic                     one_step;
  logic                     field_in_frame;
  logic                     ipv6_bare;
  logic                     correct;
  logic                     zero_checksum;
  logic                     use_trailer;
  logic      [   LEN_W-1:0] ptp_offset;
  elapsed_t                 egress_count;
  elapsed_t                 ingress_count;
  logic      [        31:0] offset_ns;
  logic      [SCALED_W-1:0] part_sum;
  logic      [SCALED_W-1:0] part_carry;
  logic      [    HALF_W:0] low_sum;
  logic      [  HIGH_W-1:0] high_sum;
  logic      [  HIGH_W-1:0] high_carry;
  logic      [SCALED_W-1:0] residence;

  // field places in the frame
  logic      [   POS_W-1:0] correction_pos;
  logic      [   POS_W-1:0] checksum_pos;
  logic      [   POS_W-1:0] length_pos;
  logic      [   POS_W-1:0] trailer_pos;
  logic                     length_seen;
  logic                     trailer_armed;
  logic      [        15:0] message_length;

  // trailer compensation
  logic                     corrected;
  logic      [        63:0] old_correction;
  logic      [        63:0] new_correction;
  logic      [        17:0] old_sum;
  logic      [        17:0] new_sum_inverted;
  logic      [        17:0] old_sum_q;
  logic      [        17:0] new_sum_inverted_q;
  logic      [        18:0] total;
  logic      [        16:0] folded;
  logic      [        15:0] adjust;

  window_t                  window;
  logic      [  WINDOW-1:0] window_keep;
  window_t                  patched;

  logic                     correction_hit;
  logic                     checksum_hit;
  logic                     length_hit;
  logic                     trailer_hit;
  logic      [         3:0] correction_lane;
  logic      [         3:0] checksum_lane;
  logic      [         3:0] length_lane;
  logic      [         3:0] trailer_lane;
  logic      [        63:0] correction_in;
  logic      [        63:0] correction_out;
  logic      [        15:0] trailer_in;
  logic      [        15:0] trailer_out;
  logic      [        15:0] trailer_adjust;
  logic      [        16:0] trailer_sum;
  logic      [        15:0] length_in;

  function automatic logic hits(input logic [POS_W-4:0] beat, input logic [INDEX_W-1:0] index);
    return beat == (POS_W - 3)'(index);
  endfunction

  function automatic logic [15:0] swap16(input logic [15:0] value);
    return {value[7:0], value[15:8]};
  endfunction

  // both octets of a two-octet field inside the frame
  function automatic logic pair_kept(input logic [WINDOW-1:0] keep, input logic [3:0] lane);
    return keep[lane] && keep[lane+4'd1];
  endfunction

  // handshakes: a sop beat enters only with the MAC's start
  assign take = hold_valid && out.ready && out.valid;
  assign load_sop = in.valid && in.sop && !hold_valid && mac_start;
  assign load_next = in.valid && !in.sop && (!hold_valid || take);
  assign in.ready = in.sop ? !hold_valid && mac_start : !hold_valid || take;

  // window of the held beat and the next one
  assign window = {in.data, hold_data};
  assign window_keep = {in.keep & {8{in.valid && !hold_eop}}, hold_keep};

  assign correction_lane = {1'b0, correction_pos[2:0]};
  assign checksum_lane = {1'b0, checksum_pos[2:0]};
  assign length_lane = {1'b0, length_pos[2:0]};
  assign trailer_lane = {1'b0, trailer_pos[2:0]};

  assign correction_hit = correct && hits(correction_pos[POS_W-1:3], hold_index);
  assign checksum_hit = zero_checksum && hits(checksum_pos[POS_W-1:3], hold_index);
  assign length_hit = use_trailer && !length_seen && hits(length_pos[POS_W-1:3], hold_index);
  assign trailer_hit = use_trailer && trailer_armed && corrected
      && hits(trailer_pos[POS_W-1:3], hold_index);

  // a field reaching into the next beat waits for it
  assign need_next = !hold_eop && (
      (correction_hit && correction_lane != 4'd0)
      || (checksum_hit && checksum_lane == 4'd7)
      || (length_hit && length_lane == 4'd7)
      || (trailer_hit && trailer_lane == 4'd7));

  // correction
  always_comb begin
    for (int octet = 0; octet < 8; octet++) begin
      correction_in[8*(7-octet)+:8] = window[correction_lane+4'(octet)];
    end
  end

  assign correction_out = correction_in + {16'd0, residence};

  // trailer, read high octet first for an even message length
  assign length_in = {window[length_lane], window[length_lane+4'd1]};
  assign trailer_in = {window[trailer_lane], window[trailer_lane+4'd1]};
  assign trailer_adjust = message_length[0] ? swap16(adjust) : adjust;
  assign trailer_sum = {1'b0, trailer_in} + {1'b0, trailer_adjust};
  assign trailer_out = trailer_sum[15:0] + 16'(trailer_sum[16]);

  always_comb begin
    logic correction_kept;
    correction_kept = &window_keep[correction_lane+:8];
    patched = window;
    if (correction_hit && correction_kept) begin
      for (int octet = 0; octet < 8; octet++) begin
        patched[correction_lane+4'(octet)] = correction_out[8*(7-octet)+:8];
      end
    end
    if (checksum_hit && pair_kept(window_keep, checksum_lane)) begin
      patched[checksum_lane] = 8'h00;
      patched[checksum_lane+4'd1] = 8'h00;
    end
    if (trailer_hit && pair_kept(window_keep, trailer_lane)) begin
      patched[trailer_lane] = trailer_out[15:8];
      patched[trailer_lane+4'd1] = trailer_out[7:0];
    end
  end

  // output
  assign out.valid = hold_valid ? !need_next || in.valid : in.valid && in.sop;
  assign out.data = hold_valid ? patched[7:0] : in.data;
  assign out.keep = hold_valid ? hold_keep : in.keep;
  assign out.sop = hold_valid ? hold_sop : in.sop;
  assign out.eop = hold_valid ? hold_eop : in.eop;
  assign out.err = hold_valid ? hold_err : in.err;
  // the egress stream holds a frame's meta over all its beats, and the MAC reads it at the start
  assign out.meta = in.meta;
  assign out.start_ok = !hold_valid && in.start_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (load_sop || load_next) begin
      hold_valid <= 1'b1;
    end else if (take) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_index <= '0;
    end else if (load_sop) begin
      hold_index <= '0;
    end else if (load_next) begin
      hold_index <= hold_index + 1'b1;
    end
  end

  // a beat loaded behind a taken one carries that beat's patch in its low octets
  always_ff @(posedge clk) begin
    if (load_sop) begin
      hold_data <= in.data;
    end else if (load_next) begin
      hold_data <= take ? patched[15:8] : in.data;
    end
    if (load_sop || load_next) begin
      hold_keep <= in.keep;
      hold_sop <= in.sop;
      hold_eop <= in.eop;
      hold_err <= in.err;
    end
  end

  // plan of the frame, none for a frame cut before the end of its correction field
  assign field_in_frame = (LEN_W + 1)'(in.meta.length)
      >= (LEN_W + 1)'(in.meta.edit.ptp_offset) + (LEN_W + 1)'(CORRECTION_END);
  assign one_step = in.meta.edit.ptp_event && !in.meta.edit.no_edit && field_in_frame;
  assign ipv6_bare = in.meta.edit.ptp_ipv6 && !in.meta.edit.ptp_trailer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      correct <= 1'b0;
      zero_checksum <= 1'b0;
      use_trailer <= 1'b0;
      no_update <= 1'b0;
    end else begin
      no_update <= 1'b0;
      if (load_sop) begin
        correct <= one_step && !ipv6_bare;
        zero_checksum <= one_step && in.meta.edit.ptp_udp && !in.meta.edit.ptp_ipv6
            && !in.meta.edit.ptp_trailer;
        use_trailer <= one_step && in.meta.edit.ptp_udp && in.meta.edit.ptp_trailer;
        no_update <= one_step && ipv6_bare;
      end else if (take && hold_eop) begin
        {correct, zero_checksum, use_trailer} <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_sop) begin
      ptp_offset <= in.meta.edit.ptp_offset;
      egress_count <= start_elapsed;
      ingress_count <= in.meta.ingress_elapsed;
      offset_ns <= tx_ts_offset;
    end
  end

  // Residence is needed from the third beat on, which is held no sooner than three cycles after
  // the start. The egress count, the negated ingress count and the offset are summed over those
  // two cycles, one carry-save row and the low half first, then the high half.
  always_comb begin
    logic [SCALED_W-1:0] egress_bits;
    logic [SCALED_W-1:0] negated;
    logic [SCALED_W-1:0] scaled_offset;
    egress_bits = egress_count;
    negated = ~ingress_count;
    scaled_offset = {offset_ns, 16'd0};
    part_sum = egress_bits ^ negated ^ scaled_offset;
    part_carry = {
      (egress_bits[SCALED_W-2:0] & negated[SCALED_W-2:0])
          | (egress_bits[SCALED_W-2:0] & scaled_offset[SCALED_W-2:0])
          | (negated[SCALED_W-2:0] & scaled_offset[SCALED_W-2:0]),
      1'b1
    };
  end

  always_ff @(posedge clk) begin
    low_sum <= {1'b0, part_sum[HALF_W-1:0]} + {1'b0, part_carry[HALF_W-1:0]};
    high_sum <= part_sum[SCALED_W-1:HALF_W];
    high_carry <= part_carry[SCALED_W-1:HALF_W];
    residence <= {high_sum + high_carry + HIGH_W'(low_sum[HALF_W]), low_sum[HALF_W-1:0]};
  end

  assign correction_pos = POS_W'(ptp_offset) + POS_W'(8);
  assign checksum_pos = POS_W'(ptp_offset) - POS_W'(2);
  assign length_pos = POS_W'(ptp_offset) + POS_W'(2);

  // message length, then the trailer place a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_seen <= 1'b0;
      trailer_armed <= 1'b0;
    end else if (load_sop) begin
      length_seen <= 1'b0;
      trailer_armed <= 1'b0;
    end else begin
      if (take && length_hit && pair_kept(window_keep, length_lane)) begin
        length_seen <= 1'b1;
      end
      trailer_armed <= length_seen && message_length >= MIN_MESSAGE;
    end
  end

  always_ff @(posedge clk) begin
    if (take && length_hit) begin
      message_length <= length_in;
    end
    trailer_pos <= POS_W'(ptp_offset) + POS_W'(message_length);
  end

  // Ones' complement change of the correction field, over two cycles. The trailer is at least
  // four beats behind the field's first beat, so the sum is ready before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected <= 1'b0;
    end else if (load_sop) begin
      corrected <= 1'b0;
    end else if (take && correction_hit && &window_keep[correction_lane+:8]) begin
      corrected <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && correction_hit) begin
      old_correction <= correction_in;
      new_correction <= correction_out;
    end
  end

  always_comb begin
    old_sum = '0;
    new_sum_inverted = '0;
    for (int word = 0; word < 4; word++) begin
      old_sum = old_sum + 18'(old_correction[16*word+:16]);
      new_sum_inverted = new_sum_inverted + 18'(~new_correction[16*word+:16]);
    end
  end

  always_ff @(posedge clk) begin
    old_sum_q <= old_sum;
    new_sum_inverted_q <= new_sum_inverted;
  end

  // eight words that are never all zero, so the folded sum is never zero
  assign total = {1'b0, old_sum_q} + {1'b0, new_sum_inverted_q};
  assign folded = {1'b0, total[15:0]} + 17'(total[18:16]);

  always_ff @(posedge clk) begin
    adjust <= folded[15:0] + 16'(folded[16]);
  end

endmodule
