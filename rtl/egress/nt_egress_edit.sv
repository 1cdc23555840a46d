module nt_egress_edit
  import nt_pkg::*;
#(
    parameter int DEST_PORT = 0,
    localparam int WORD_INDEX_W = 9
) (
    input logic clk,
    input logic rst_n,

    // reader
    input  remark_cfg_t                   remark,
    input  logic                          frame_valid,
    input  logic      [        LEN_W-1:0] frame_length,
    input  logic      [       PORT_W-1:0] frame_src_port,
    input  ptp_time_t                     frame_ts,
    input  elapsed_t                      frame_elapsed,
    input  edit_t                         frame_edit,
    input  logic                          start_ok,
    input  logic                          withdraw,
    output logic      [ WORD_INDEX_W-1:0] word_index,
    input  logic      [             63:0] word_lo,
    input  logic      [             31:0] word_hi,
    input  logic                          word_lo_present,
    input  logic                          word_hi_present,
    output logic                          in_frame,
    output logic                          held,
    output logic      [FRAME_CELLS_W-1:0] cells_consumed,
    output logic                          frame_done,

    // transmit stream
    output logic            tx_valid,
    input  logic            tx_ready,
    output logic     [63:0] tx_data,
    output logic     [ 7:0] tx_keep,
    output logic            tx_sop,
    output logic            tx_eop,
    output tx_meta_t        tx_meta
);

  localparam int TAG_BYTES = 4;
  localparam logic [15:0] CTAG_TPID = 16'h8100;

  // edit of the head frame for this port
  edit_t                    edit;
  logic                     pass;
  logic                     push;
  logic                     pop;
  logic                     out_tagged;
  logic  [       LEN_W-1:0] length;
  logic  [       LEN_W-1:0] edited_length;
  edit_t                    edited;
  logic  [            31:0] tag;
  logic  [             2:0] tag_pcp;
  logic                     tag_dei;
  logic  [WORD_INDEX_W-1:0] last_in_word;
  logic  [WORD_INDEX_W-1:0] last_out_word;

  assign edit = frame_edit;
  assign length = frame_length;
  assign out_tagged = !edit.untagged[DEST_PORT];
  assign pass = DEST_PORT == HOST_PORT || edit.no_edit;
  assign push = !pass && !edit.tagged_in && out_tagged;
  assign pop = !pass && edit.tagged_in && !out_tagged;
  assign edited_length = push ? length + LEN_W'(TAG_BYTES)
      : pop ? length - LEN_W'(TAG_BYTES) : length;
  assign tag = {edit.vid[7:0], tag_pcp, tag_dei, edit.vid[11:8], CTAG_TPID[7:0], CTAG_TPID[15:8]};
  // the PTP message moves with the tag
  always_comb begin
    edited = edit;
    edited.ptp_offset = push ? edit.ptp_offset + LEN_W'(TAG_BYTES)
        : pop ? edit.ptp_offset - LEN_W'(TAG_BYTES) : edit.ptp_offset;
  end

  assign last_in_word = WORD_INDEX_W'((length - 1'b1) >> 3);
  assign last_out_word = WORD_INDEX_W'((edited_length - 1'b1) >> 3);

  // beat sequencing
  logic [WORD_INDEX_W-1:0] beat;
  logic                    shift;
  logic                    need_hi;
  logic                    data_ready;
  logic                    take_beat;
  logic                    last_beat;

  assign shift = push || pop;
  assign word_index = (push && beat >= WORD_INDEX_W'(2)) ? beat - 1'b1 : beat;
  assign need_hi = (beat == WORD_INDEX_W'(1) && pop)
      || (beat >= WORD_INDEX_W'(2) && shift && word_index < last_in_word);
  assign data_ready = in_frame ? word_lo_present && (!need_hi || word_hi_present) : start_ok;
  assign take_beat = frame_valid && data_ready && (!tx_valid || tx_ready) && !withdraw;
  assign last_beat = beat == last_out_word;
  assign frame_done = take_beat && last_beat;
  assign cells_consumed = FRAME_CELLS_W'(word_index >> 2);

  // a frame handed back leaves the editor with its offered beat
  always_ff @(posedge clk) begin
    if (!rst_n || withdraw) begin
      in_frame <= 1'b0;
      beat <= '0;
    end else if (take_beat) begin
      in_frame <= !last_beat;
      beat <= last_beat ? '0 : beat + 1'b1;
    end
  end

  // remarking by color, fixed when the frame starts; the tag goes out in beat 1
  logic       remark_on;
  logic [3:0] remark_entry;

  assign remark_on = edit.color == COLOR_GREEN ? remark.green_enable : remark.yellow_enable;
  assign remark_entry = edit.color == COLOR_GREEN ? remark.green[edit.pcp]
      : remark.yellow[edit.pcp];

  always_ff @(posedge clk) begin
    if (take_beat && !in_frame) begin
      tag_pcp <= remark_on ? remark_entry[2:0] : edit.pcp;
      tag_dei <= remark_on ? remark_entry[3] : edit.dei;
    end
  end

  // beat data
  logic [63:0] beat_data;
  logic [ 7:0] beat_keep;

  always_comb begin
    beat_data = word_lo;
    if (beat == WORD_INDEX_W'(1)) begin
      if (pop) begin
        beat_data[63:32] = word_hi;
      end else if (!pass && out_tagged) begin
        beat_data[63:32] = tag;
      end
    end else if (beat != '0 && shift) begin
      beat_data = {word_hi, word_lo[63:32]};
    end
  end

  assign beat_keep = (!last_beat || edited_length[2:0] == 3'd0) ? 8'hFF
      : 8'hFF >> (4'd8 - {1'b0, edited_length[2:0]});

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n || withdraw) begin
      tx_valid <= 1'b0;
    end else if (take_beat) begin
      tx_valid <= 1'b1;
    end else if (tx_ready) begin
      tx_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        tx_data[8*k+:8] <= beat_keep[k] ? beat_data[8*k+:8] : 8'h00;
      end
      tx_keep <= beat_keep;
      tx_sop <= !in_frame;
      tx_eop <= last_beat;
      tx_meta <= '{
          src_port: frame_src_port,
          length: edited_length,
          ingress_ts: frame_ts,
          ingress_elapsed: frame_elapsed,
          edit: edited
      };
    end
  end

  // a MAC takes a beat in every cycle of a frame unless it holds the frame for an express one
  always_ff @(posedge clk) begin
    if (!rst_n || withdraw) begin
      held <= 1'b0;
    end else begin
      held <= in_frame && tx_valid && !tx_ready;
    end
  end

endmodule
