module nt_egress_channel
  import nt_pkg::*;
  import nt_sched_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int CHANNEL = 0,
    parameter int KEY_W = 8,
    parameter int BANK_INDEX_W = 2,
    parameter int DESC_INDEX_W = DESC_W,
    localparam int NUM_BANKS = NUM_PORTS / 2
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  remark_cfg_t                                                    remark,
    input  logic                                                           port_idle,
    output logic                                                           in_frame,
           nt_egress_channel_if.channel                                    link,
    output logic                        [    NUM_BANKS-1:0]                req_valid,
    output cell_t                       [    NUM_BANKS-1:0]                req_cell,
    output logic                        [    NUM_BANKS-1:0][    KEY_W-1:0] req_key,
    output logic                        [              3:0]                req_copies,
    output logic                                                           req_discard,
    input  logic                        [    NUM_BANKS-1:0]                grant,
    input  logic                        [    NUM_BANKS-1:0]                rsp_hit,
    input  logic                        [    NUM_BANKS-1:0][CELL_BITS-1:0] rsp_data,
    input  cell_t                       [    NUM_BANKS-1:0]                rsp_link,
    output logic                                                           read_counts,
    output logic                                                           defer_valid,
    output cell_t                                                          defer_cell,
    output logic                        [ BANK_INDEX_W-1:0]                defer_bank,
    output logic                        [              3:0]                defer_copies,
    input  logic                                                           defer_take,
    output logic                                                           credit_valid,
    output logic                        [       PORT_W-1:0]                credit_port,
    output tclass_t                                                        credit_class,
    output logic                        [FRAME_CELLS_W-1:0]                credit_cells,
           nt_stream_if.source                                             tx
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int DEST = (CHANNEL == HOST_CHANNEL) ? HOST_PORT : CHANNEL / 2;
  localparam int KIND = (CHANNEL == HOST_CHANNEL) ? 0 : CHANNEL % 2;
  localparam int WORD_INDEX_W = 9;

  // cells held before sop: every first cell, the most the sop latency bound allows
  localparam int START_CELLS = NUM_BANKS;

  localparam int RING_SLOTS = 8;

  function automatic logic [3:0] bytes_of_keep(input logic [7:0] keep);
    logic [3:0] count;
    count = '0;
    for (int lane = 0; lane < 8; lane++) begin
      count = count + 4'(keep[lane]);
    end
    return count;
  endfunction

  // frame class from the scheduler's hand-over to the eop beat, and the beats the MAC takes
  tclass_t                                         channel_class;
  logic                                            channel_sending;
  logic      [  NUM_CLASSES-1:0]                   channel_held;
  logic                                            mac_taken;
  logic                                            mac_sop;
  logic                                            mac_eop;
  logic      [              3:0]                   mac_bytes;
  logic      [        LEN_W-1:0]                   mac_length;

  logic                                            frame_valid;
  logic      [        LEN_W-1:0]                   frame_length;
  logic      [       PORT_W-1:0]                   frame_src_port;
  ptp_time_t                                       frame_ts;
  elapsed_t                                        frame_elapsed;
  edit_t                                           frame_edit;
  logic                                            start_ok;
  logic                                            permit_fail;
  logic                                            permit_hold;
  logic                                            mac_start;
  logic      [              1:0]                   defer_push;
  cell_t     [              1:0]                   defer_push_cell;
  logic      [              1:0][BANK_INDEX_W-1:0] defer_push_bank;
  logic      [              3:0]                   defer_push_copies;
  logic                                            defer_room;
  logic      [ WORD_INDEX_W-1:0]                   word_index;
  logic      [             63:0]                   word_lo;
  logic      [             31:0]                   word_hi;
  logic                                            word_lo_present;
  logic                                            word_hi_present;
  logic                                            held;
  logic      [FRAME_CELLS_W-1:0]                   cells_consumed;
  logic                                            frame_done;
  logic                                            edit_valid;
  logic                                            edit_ready;
  logic      [             63:0]                   edit_data;
  logic      [              7:0]                   edit_keep;
  logic                                            edit_sop;
  logic                                            edit_eop;
  tx_meta_t                                        edit_meta;

  // A frame has started once its MAC takes the sop beat. The R-TAG stage takes the sop beat of
  // a frame marked for strip a cycle before the MAC does, and such a frame counts from there,
  // or the pick behind a short one would come a cycle too late for the transmit gap.
  logic                                            sop_taken;
  logic                                            strip_marked;

  if (DEST == HOST_PORT) begin : g_host_strip
    assign strip_marked = 1'b0;
  end else begin : g_strip
    assign strip_marked = !edit_meta.edit.no_edit && !edit_meta.edit.rtag_insert[DEST]
        && edit_meta.edit.rtag_strip[DEST];
  end

  // the head frame's C-tag is popped
  logic head_pop;

  if (DEST == HOST_PORT) begin : g_host_pop
    assign head_pop = 1'b0;
  end else begin : g_pop
    assign head_pop = !frame_edit.no_edit && frame_edit.tagged_in && frame_edit.untagged[DEST];
  end

  assign sop_taken = (mac_taken && mac_sop)
      || (edit_valid && edit_ready && edit_sop && strip_marked);

  // The last beats of the frame before can still wait behind the editor for the MAC, and a
  // withdrawal would drop them, so a link fault hands frames back only while the MAC is between
  // frames.
  logic fault_discarding;

  assign fault_discarding = link.discarding && !channel_sending;

  nt_egress_reader #(
      .NUM_BANKS   (NUM_BANKS),
      .START_CELLS (START_CELLS),
      .PREEMPTABLE (KIND == 1),
      .KEY_W       (KEY_W),
      .DESC_INDEX_W(DESC_INDEX_W)
  ) u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (link.load),
      .peek           (link.peek),
      .load_desc      (link.desc),
      .load_index     (link.index),
      .load_class     (link.tclass),
      .load_discard   (link.discard),
      .load_fresh     (link.fresh),
      .discarding     (fault_discarding),
      .port_idle      (port_idle),
      .want_frame     (link.want_frame),
      .want_discard   (link.want_discard),
      .take_pick      (link.take_pick),
      .req_valid      (req_valid),
      .req_cell       (req_cell),
      .req_key        (req_key),
      .req_copies     (req_copies),
      .req_discard    (req_discard),
      .grant          (grant),
      .rsp_hit        (rsp_hit),
      .rsp_data       (rsp_data),
      .rsp_link       (rsp_link),
      .credit_valid   (credit_valid),
      .credit_class   (credit_class),
      .credit_cells   (credit_cells),
      .frame_valid    (frame_valid),
      .frame_length   (frame_length),
      .frame_src_port (frame_src_port),
      .frame_ts       (frame_ts),
      .frame_elapsed  (frame_elapsed),
      .frame_edit     (frame_edit),
      .start_ok       (start_ok),
      .word_index     (word_index),
      .word_lo        (word_lo),
      .word_hi        (word_hi),
      .word_lo_present(word_lo_present),
      .word_hi_present(word_hi_present),
      .in_frame       (in_frame),
      .held           (held),
      .sop_taken      (sop_taken),
      .head_pop       (head_pop),
      .out_free       (!edit_valid),
      .cells_consumed (cells_consumed),
      .frame_done     (frame_done),
      .mac_start      (mac_start),
      .start_valid    (link.start_valid),
      .start_index    (link.start_index),
      .permit_fail    (permit_fail),
      .permit_hold    (permit_hold),
      .withdrawing    (link.withdrawing),
      .return_valid   (link.return_valid),
      .return_frames  (link.return_frames),
      .return_class   (link.return_class),
      .return_index   (link.return_index),
      .return_length  (link.return_length),
      .return_done    (link.return_done),
      .read_counts    (read_counts),
      .defer_push     (defer_push),
      .defer_cell     (defer_push_cell),
      .defer_bank     (defer_push_bank),
      .defer_copies   (defer_push_copies),
      .defer_room     (defer_room)
  );

  assign mac_start = mac_taken && mac_sop;

  nt_egress_defer #(
      .BANK_INDEX_W(BANK_INDEX_W),
      .FRAME_SLOTS (RING_SLOTS)
  ) u_defer (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (defer_push),
      .push_cell  (defer_push_cell),
      .push_bank  (defer_push_bank),
      .push_copies(defer_push_copies),
      .head_valid (defer_valid),
      .head_cell  (defer_cell),
      .head_bank  (defer_bank),
      .head_copies(defer_copies),
      .take       (defer_take),
      .room       (defer_room)
  );

  nt_egress_edit #(
      .DEST_PORT(DEST)
  ) u_edit (
      .clk            (clk),
      .rst_n          (rst_n),
      .remark         (remark),
      .frame_valid    (frame_valid),
      .frame_length   (frame_length),
      .frame_src_port (frame_src_port),
      .frame_ts       (frame_ts),
      .frame_elapsed  (frame_elapsed),
      .frame_edit     (frame_edit),
      .start_ok       (start_ok),
      .withdraw       (link.withdrawing),
      .word_index     (word_index),
      .word_lo        (word_lo),
      .word_hi        (word_hi),
      .word_lo_present(word_lo_present),
      .word_hi_present(word_hi_present),
      .in_frame       (in_frame),
      .held           (held),
      .cells_consumed (cells_consumed),
      .frame_done     (frame_done),
      .tx_valid       (edit_valid),
      .tx_ready       (edit_ready),
      .tx_data        (edit_data),
      .tx_keep        (edit_keep),
      .tx_sop         (edit_sop),
      .tx_eop         (edit_eop),
      .tx_meta        (edit_meta)
  );

  // frames to the host keep their received form, so the host channel has no R-TAG stage
  if (DEST == HOST_PORT) begin : g_host
    assign edit_ready = tx.ready;
    assign tx.valid = edit_valid;
    assign tx.data = edit_data;
    assign tx.keep = edit_keep;
    assign tx.sop = edit_sop;
    assign tx.eop = edit_eop;
    assign tx.meta = edit_meta;
  end else begin : g_rtag
    nt_egress_rtag #(
        .DEST_PORT(DEST)
    ) u_rtag (
        .clk      (clk),
        .rst_n    (rst_n),
        .withdraw (link.withdrawing),
        .in_valid (edit_valid),
        .in_ready (edit_ready),
        .in_data  (edit_data),
        .in_keep  (edit_keep),
        .in_sop   (edit_sop),
        .in_eop   (edit_eop),
        .in_meta  (edit_meta),
        .out_valid(tx.valid),
        .out_ready(tx.ready),
        .out_data (tx.data),
        .out_keep (tx.keep),
        .out_sop  (tx.sop),
        .out_eop  (tx.eop),
        .out_meta (tx.meta)
    );
  end

  assign credit_port = PORT_W'(DEST);

  nt_sched_track u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (link.load),
      .load_class  (link.tclass),
      .load_discard(link.discard),
      .taken       (mac_taken),
      .taken_eop   (mac_eop),
      .undo        (link.return_done),
      .undo_frames (link.return_frames),
      .head_class  (channel_class),
      .sending     (channel_sending),
      .held_classes(channel_held)
  );

  // The guard band test again at the MAC's start. A sop beat offered without it is withdrawn
  // in the next cycle. The permit is held low in the cycle of every withdrawal, one at a link
  // fault included, so that the MAC cannot take the beat. The host has no gates.
  if (DEST == HOST_PORT) begin : g_host_start
    logic unused_held;

    assign unused_held = ^{channel_held, mac_bytes, mac_length};
    assign tx.start_ok = !permit_hold;
    assign permit_fail = 1'b0;
  end else begin : g_start
    logic [DUR_W-1:0] start_duration;
    logic             permit;

    assign start_duration = wire_duration(mac_length, START_EXTRA_BYTES, 0);
    assign permit = link.gate_open[channel_class] && fits(
        start_duration, link.gate_close[channel_class]
    );
    assign tx.start_ok = permit && !permit_hold;
    assign permit_fail = tx.valid && tx.sop && !permit;
  end

  // no egress stage marks a frame bad, and an underrun shows as valid low
  assign tx.err = 1'b0;

  // beats as the MAC takes them, for the shaper, the start permit and overrun
  assign mac_taken = tx.valid && tx.ready;
  assign mac_sop = tx.sop;
  assign mac_eop = tx.eop;
  assign mac_length = tx.meta.length;
  assign mac_bytes = tx.eop ? bytes_of_keep(tx.keep) : 4'd8;

  assign link.head_class = channel_class;
  assign link.sending = channel_sending;
  assign link.held = channel_held;
  assign link.beat_taken = mac_taken;
  assign link.beat_sop = mac_sop;
  assign link.beat_eop = mac_eop;
  assign link.beat_bytes = mac_bytes;

endmodule
