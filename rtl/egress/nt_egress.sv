module nt_egress
  import nt_pkg::*;
  import nt_sched_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int GCL_DEPTH = 64,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_done,
    input  cfg_t                                  cfg,
           nt_time_if.sink                        time_in,
           nt_enq_if.sink                         enq,
    output port_mask_t                            desc_avail,
           nt_bank_rd_if.client                   bank_rd,
           nt_free_if.source                      free,
           nt_credit_if.source                    credit,
           nt_stream_bus_if.source                tx,
    input  port_mask_t                            link_fault,
           nt_reg_bus_if.device                   sched_bus,
           nt_reg_bus_if.device                   edit_bus,
    output logic                   [MAX_PORTS-1:0] hold_request,
    output logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] irq_event,
    output port_cnt_ev_t           [MAX_DEST-1:0] cnt_ev,
    output logic                                  clear_done
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int CELLS_PER_BANK = TOTAL_CELLS / NUM_BANKS;
  localparam int KEY_W = 8;
  localparam int READ_COUNT_W = 4;
  localparam int WORD_INDEX_W = 9;

  // cells held before sop: every first cell, the most the sop latency bound allows
  localparam int START_CELLS = NUM_BANKS;

  // A port counts as idle this many cycles after its last frame ended, more than any urgent bank
  // read can wait (unit description, bank read arbitration).
  localparam int IDLE_CYCLES = 16;
  localparam int IDLE_W = $clog2(IDLE_CYCLES + 1);

  localparam int GCL_INDEX_W = $clog2(GCL_DEPTH);
  localparam int NB_W = (NUM_BANKS <= 2) ? 1 : $clog2(NUM_BANKS);
  localparam int RING_SLOTS = 8;

  // the egress block reads only the per-port transmit fields
  logic unused_cfg;

  assign unused_cfg = ^{cfg.fdb_learn_enable, cfg.aging_period, cfg.aging_enable, cfg.pool_cells,
                        cfg.headroom_cells};

  // scheduler registers
  gate_admin_t [NUM_PORTS-1:0]                             gate_admin;
  cbs_cfg_t    [NUM_PORTS-1:0][NUM_CLASSES-1:0]            cbs_cfg;
  logic        [NUM_PORTS-1:0]                             config_change;
  logic        [NUM_PORTS-1:0]                             gcl_write;
  logic        [GCL_INDEX_W-1:0]                           gcl_index      [NUM_PORTS];
  gate_entry_t                                             gcl_entry;
  logic        [NUM_PORTS-1:0]                             window_load;
  logic        [GCL_INDEX_W-1:0]                           window_index   [NUM_PORTS];
  gate_entry_t [NUM_PORTS-1:0]                             admin_entry;
  logic                                                    gate_error;
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]            gate_open;
  time_left_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0]            gate_close;
  logic        [NUM_PORTS-1:0]                             gate_hold;
  logic        [NUM_PORTS-1:0]                             gate_swap;
  logic        [NUM_PORTS-1:0]                             gate_pending;
  logic        [NUM_PORTS-1:0]                             gate_running;
  logic        [GCL_INDEX_W-1:0]                           gate_index     [NUM_PORTS];
  logic        [NUM_PORTS-1:0][INTERVAL_W-1:0]             gate_cycle_time;
  logic signed [NUM_PORTS-1:0][NUM_CLASSES-1:0][31:0]      credit_bits;
  logic        [MAX_DEST-1:0]                              tx_overrun;

  nt_sched_regs #(
      .NUM_PORTS(NUM_PORTS),
      .GCL_DEPTH(GCL_DEPTH)
  ) u_sched_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .bus            (sched_bus),
      .admin          (gate_admin),
      .cbs            (cbs_cfg),
      .config_change  (config_change),
      .gcl_write      (gcl_write),
      .gcl_index      (gcl_index),
      .gcl_entry      (gcl_entry),
      .window_load    (window_load),
      .window_index   (window_index),
      .admin_entry    (admin_entry),
      .error_event    (gate_error),
      .gate_open      (gate_open),
      .admin_pending  (gate_pending),
      .running        (gate_running),
      .hold           (gate_hold),
      .oper_index     (gate_index),
      .oper_cycle_time(gate_cycle_time),
      .credit         (credit_bits)
  );

  remark_cfg_t [MAX_DEST-1:0] remark;

  nt_egress_remark_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_edit_regs (
      .clk   (clk),
      .rst_n (rst_n),
      .bus   (edit_bus),
      .remark(remark)
  );

  always_comb begin
    hold_request = '0;
    hold_request[NUM_PORTS-1:0] = gate_hold;
    irq_event = '0;
    irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_SWAP] = |gate_swap;
    irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_ERROR] = gate_error;
  end

  // per-channel frame classes, from the scheduler's hand-over to the eop beat
  tclass_t  [NUM_CHANNELS-1:0]                  channel_class;
  logic     [NUM_CHANNELS-1:0]                  channel_sending;
  logic     [NUM_CHANNELS-1:0][NUM_CLASSES-1:0] channel_held;
  logic     [NUM_CHANNELS-1:0]                  mac_start_ok;
  logic     [NUM_CHANNELS-1:0]                  mac_taken;
  logic     [NUM_CHANNELS-1:0]                  mac_sop;
  logic     [NUM_CHANNELS-1:0]                  mac_eop;
  logic     [NUM_CHANNELS-1:0][            3:0] mac_bytes;
  tx_meta_t [NUM_CHANNELS-1:0]                  mac_meta;

  function automatic logic [3:0] bytes_of_keep(input logic [7:0] keep);
    logic [3:0] count;
    count = '0;
    for (int lane = 0; lane < 8; lane++) begin
      count = count + 4'(keep[lane]);
    end
    return count;
  endfunction

  // per-destination scheduler handoff
  logic    [    MAX_DEST-1:0][             1:0]            sched_load;
  desc_t   [    MAX_DEST-1:0]                              sched_desc;
  logic    [    MAX_DEST-1:0][      DESC_W-1:0]            sched_index;
  tclass_t [    MAX_DEST-1:0]                              sched_class;
  logic    [    MAX_DEST-1:0]                              sched_discard;
  logic    [    MAX_DEST-1:0]                              drop_link;

  // per-channel reader signals
  logic    [NUM_CHANNELS-1:0]                              channel_in_frame;
  logic    [   NUM_PORTS:0]                                line_idle;
  port_mask_t                                              enq_fresh;
  logic    [NUM_CHANNELS-1:0]                              want_frame;
  logic    [NUM_CHANNELS-1:0]                              want_discard;
  logic    [NUM_CHANNELS-1:0]                              take_pick;
  logic    [NUM_CHANNELS-1:0]                              withdrawing;
  logic    [NUM_CHANNELS-1:0]                              start_valid;
  logic    [NUM_CHANNELS-1:0][      DESC_W-1:0]            start_index;
  logic    [NUM_CHANNELS-1:0]                              return_valid;
  logic    [NUM_CHANNELS-1:0][             1:0]            return_frames;
  tclass_t [NUM_CHANNELS-1:0][             1:0]            return_class;
  logic    [NUM_CHANNELS-1:0][1:0][DESC_W-1:0]             return_index;
  logic    [NUM_CHANNELS-1:0][1:0][ LEN_W-1:0]             return_length;
  logic    [NUM_CHANNELS-1:0]                              return_done;
  logic    [NUM_CHANNELS-1:0]                              read_counts;
  logic    [NUM_CHANNELS-1:0]                              defer_valid;
  cell_t   [NUM_CHANNELS-1:0]                              defer_cell;
  logic    [NUM_CHANNELS-1:0][        NB_W-1:0]            defer_bank;
  logic    [NUM_CHANNELS-1:0][             3:0]            defer_copies;
  logic    [NUM_CHANNELS-1:0]                              defer_take;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_req_valid;
  cell_t   [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_req_cell;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0][KEY_W-1:0] reader_req_key;
  logic    [NUM_CHANNELS-1:0][             3:0]            reader_req_copies;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_grant;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_rsp_hit;

  // per-bank arbiter signals
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_req_valid;
  cell_t   [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_req_cell;
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0][KEY_W-1:0] bank_req_key;
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_grant;
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_rsp_hit;
  logic    [   NUM_BANKS-1:0]                              bank_clear_done;
  logic                                                    count_clear_done;
  logic    [    MAX_DEST-1:0]                              admin_clearing;
  logic    [   NUM_BANKS-1:0]                              bank_valid;
  cell_t   [   NUM_BANKS-1:0]                              bank_cell;
  logic    [   NUM_BANKS-1:0]                              free_valid;
  cell_t   [   NUM_BANKS-1:0]                              free_cell;

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_transpose
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_link
      assign bank_req_valid[b][r] = reader_req_valid[r][b];
      assign bank_req_cell[b][r]  = reader_req_cell[r][b];
      assign bank_req_key[b][r]   = reader_req_key[r][b];
      assign reader_grant[r][b]   = bank_grant[b][r];
      assign reader_rsp_hit[r][b] = bank_rsp_hit[b][r];
    end
  end

  // queues and schedulers
  for (genvar q = 0; q < MAX_DEST; q++) begin : g_dest
    if (q < NUM_PORTS || q == HOST_PORT) begin : g_used
      logic    [NUM_CLASSES-1:0] class_ready;
      logic    [NUM_CLASSES-1:0] class_queued;
      logic                      pop_valid;
      tclass_t                   pop_class;
      desc_t                     pop_desc;
      logic    [            1:0] dest_want_frame;
      logic    [            1:0] dest_want_discard;
      logic    [            1:0] dest_take_pick;
      logic    [            1:0] dest_withdrawing;
      logic    [            1:0] dest_start_valid;
      logic    [            1:0][DESC_W-1:0] dest_start_index;
      logic    [            1:0] dest_return_valid;
      logic                      return_second;
      logic                      return_apply;
      logic                      return_busy;
      logic                      pop_commit;
      logic    [    DUR_W-1:0]   head_duration      [NUM_CLASSES];
      logic    [NUM_CLASSES-1:0] class_eligible;

      if (q == HOST_PORT) begin : g_host
        assign dest_want_frame   = {1'b0, want_frame[HOST_CHANNEL]};
        assign dest_want_discard = {1'b0, want_discard[HOST_CHANNEL]};
        assign dest_take_pick    = {1'b0, take_pick[HOST_CHANNEL]};
        assign dest_withdrawing  = {1'b0, withdrawing[HOST_CHANNEL]};
        assign dest_start_valid  = {1'b0, start_valid[HOST_CHANNEL]};
        assign dest_start_index  = {DESC_W'(0), start_index[HOST_CHANNEL]};
        assign dest_return_valid = {1'b0, return_valid[HOST_CHANNEL]};
        assign return_done[HOST_CHANNEL] = return_apply;
      end else begin : g_port
        assign dest_want_frame   = want_frame[2*q+:2];
        assign dest_want_discard = want_discard[2*q+:2];
        assign dest_take_pick    = take_pick[2*q+:2];
        assign dest_withdrawing  = withdrawing[2*q+:2];
        assign dest_start_valid  = start_valid[2*q+:2];
        assign dest_start_index  = start_index[2*q+:2];
        assign dest_return_valid = return_valid[2*q+:2];
        assign return_done[2*q] = return_apply && !return_second;
        assign return_done[2*q+1] = return_apply && return_second;
      end

      // one reader's frames go back at a time, the express reader's first
      localparam int FIRST = (q == HOST_PORT) ? HOST_CHANNEL : 2 * q;
      localparam int SECOND = (q == HOST_PORT) ? HOST_CHANNEL : 2 * q + 1;

      assign return_second = !dest_return_valid[0];
      assign return_busy = dest_withdrawing != '0 || dest_return_valid != '0;

      // an enqueue to an empty queue, two cycles on, when an idle reader takes it
      logic alone_one_ago;
      logic alone_two_ago;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          alone_one_ago <= 1'b0;
          alone_two_ago <= 1'b0;
        end else begin
          alone_one_ago <= enq.valid && enq.dest[q] && class_queued == '0;
          alone_two_ago <= alone_one_ago;
        end
      end

      assign enq_fresh[q] = alone_two_ago;

      nt_egress_queue u_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .enq_valid    (enq.valid && enq.dest[q]),
          .enq_class    (enq.tclass[q]),
          .enq_desc     (enq.desc),
          .desc_avail   (desc_avail[q]),
          .class_ready  (class_ready),
          .class_queued (class_queued),
          .pop_valid    (pop_valid),
          .pop_class    (pop_class),
          .pop_commit   (pop_commit),
          .pop_discard  (sched_discard[q]),
          .pop_desc     (pop_desc),
          .pop_desc_index(sched_index[q]),
          .head_duration(head_duration),
          .start_valid  (dest_start_valid),
          .start_index  (dest_start_index),
          .return_valid (dest_return_valid != '0),
          .return_frames(return_second ? return_frames[SECOND] : return_frames[FIRST]),
          .return_class (return_second ? return_class[SECOND] : return_class[FIRST]),
          .return_index (return_second ? return_index[SECOND] : return_index[FIRST]),
          .return_length(return_second ? return_length[SECOND] : return_length[FIRST]),
          .return_apply (return_apply)
      );

      if (q == HOST_PORT) begin : g_host_eligible
        logic unused_duration;
        logic unused_queued;

        assign unused_duration = ^{head_duration[0], head_duration[1], head_duration[2],
                                   head_duration[3], head_duration[4], head_duration[5],
                                   head_duration[6], head_duration[7]};
        assign class_eligible = '1;
        assign tx_overrun[q] = 1'b0;
        assign admin_clearing[q] = 1'b0;
        assign unused_queued = ^class_queued;
      end else begin : g_gates
        logic       [         1:0]                  beat_valid;
        tclass_t    [         1:0]                  beat_class;
        logic       [         1:0][            3:0] beat_bytes;
        logic       [         1:0]                  beat_eop;
        logic       [NUM_CLASSES-1:0]               credit_ok;
        credit_t    [NUM_CLASSES-1:0]               class_credit;
        logic       [NUM_CLASSES-1:0]               gate_was_open;
        logic       [NUM_CLASSES-1:0]               sending_classes;

        nt_gate_list #(
            .GCL_DEPTH(GCL_DEPTH)
        ) u_gates (
            .clk            (clk),
            .rst_n          (rst_n),
            .now            (time_in.now),
            .step           (time_in.step_ns),
            .step_next      (time_in.step_ns_next),
            .jump           (time_in.jump),
            .admin          (gate_admin[q]),
            .config_change  (config_change[q]),
            .gcl_write      (gcl_write[q]),
            .gcl_index      (gcl_index[q]),
            .gcl_entry      (gcl_entry),
            .window_load    (window_load[q]),
            .window_index   (window_index[q]),
            .admin_entry    (admin_entry[q]),
            .gate_open      (gate_open[q]),
            .close          (gate_close[q]),
            .hold           (gate_hold[q]),
            .swap           (gate_swap[q]),
            .admin_pending  (gate_pending[q]),
            .running        (gate_running[q]),
            .oper_index     (gate_index[q]),
            .oper_cycle_time(gate_cycle_time[q]),
            .admin_clearing (admin_clearing[q])
        );

        for (genvar m = 0; m < 2; m++) begin : g_beat
          assign beat_valid[m] = mac_taken[2*q+m];
          assign beat_class[m] = channel_class[2*q+m];
          assign beat_bytes[m] = mac_bytes[2*q+m];
          assign beat_eop[m] = mac_eop[2*q+m];
        end

        nt_sched_cbs u_cbs (
            .clk       (clk),
            .rst_n     (rst_n),
            .cfg       (cbs_cfg[q]),
            .gate_open (gate_open[q]),
            .active    (class_queued | channel_held[2*q] | channel_held[2*q+1]),
            .beat_valid(beat_valid),
            .beat_class(beat_class),
            .beat_bytes(beat_bytes),
            .beat_eop  (beat_eop),
            .credit_ok (credit_ok),
            .credit    (class_credit)
        );

        for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
          assign class_eligible[c] = link_fault[q] || (gate_open[q][c] && credit_ok[c]
              && fits(head_duration[c], gate_close[q][c]));
          assign credit_bits[q][c] = 32'(class_credit[c] >>> CREDIT_FRAC);
        end

        // a gate that closes on a frame of its class still on the wire
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            gate_was_open <= '1;
          end else begin
            gate_was_open <= gate_open[q];
          end
        end

        always_comb begin
          sending_classes = '0;
          for (int m = 0; m < 2; m++) begin
            if (channel_sending[2*q+m] || (mac_taken[2*q+m] && mac_sop[2*q+m]
                && !mac_eop[2*q+m])) begin
              sending_classes[channel_class[2*q+m]] = 1'b1;
            end
          end
        end

        assign tx_overrun[q] = |(gate_was_open & ~gate_open[q] & sending_classes);
      end

      nt_sched #(
          .HAS_PREEMPTABLE(q != HOST_PORT)
      ) u_sched (
          .clk                (clk),
          .rst_n              (rst_n),
          .tx_enable          (cfg.port[q].tx_enable),
          .preemptable_classes(cfg.port[q].preemptable_classes),
          .link_fault         (link_fault[q]),
          .class_ready        (class_ready),
          .class_eligible     (class_eligible),
          .express_held       (channel_held[FIRST]),
          .preemptable_held   (q == HOST_PORT ? '0 : channel_held[SECOND]),
          .pop_valid          (pop_valid),
          .pop_class          (pop_class),
          .pop_commit         (pop_commit),
          .pop_desc           (pop_desc),
          .want_frame         (dest_want_frame),
          .want_discard       (dest_want_discard),
          .take_pick          (dest_take_pick),
          .flushing           (dest_withdrawing),
          .return_busy        (return_busy),
          .load               (sched_load[q]),
          .load_desc          (sched_desc[q]),
          .load_class         (sched_class[q]),
          .load_discard       (sched_discard[q]),
          .drop_link          (drop_link[q])
      );
    end else begin : g_absent
      logic unused_link_fault;

      assign unused_link_fault = link_fault[q];
      assign desc_avail[q] = 1'b0;
      assign enq_fresh[q] = 1'b0;
      assign sched_load[q] = '0;
      assign sched_desc[q] = '0;
      assign sched_index[q] = '0;
      assign sched_class[q] = '0;
      assign sched_discard[q] = 1'b0;
      assign drop_link[q] = 1'b0;
      assign tx_overrun[q] = 1'b0;
      assign admin_clearing[q] = 1'b0;
    end
  end

  // readers and editors
  logic     [NUM_CHANNELS-1:0]                    credit_valid;
  logic     [NUM_CHANNELS-1:0][       PORT_W-1:0] credit_port;
  tclass_t  [NUM_CHANNELS-1:0]                    credit_class;
  logic     [NUM_CHANNELS-1:0][FRAME_CELLS_W-1:0] credit_cells;
  logic     [NUM_CHANNELS-1:0]                    tx_valid;
  logic     [NUM_CHANNELS-1:0][             63:0] tx_data;
  logic     [NUM_CHANNELS-1:0][              7:0] tx_keep;
  logic     [NUM_CHANNELS-1:0]                    tx_sop;
  logic     [NUM_CHANNELS-1:0]                    tx_eop;
  tx_meta_t [NUM_CHANNELS-1:0]                    tx_meta;

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_channel
    localparam int DEST = (r == HOST_CHANNEL) ? HOST_PORT : r / 2;
    localparam int KIND = (r == HOST_CHANNEL) ? 0 : r % 2;

    logic                          frame_valid;
    logic      [        LEN_W-1:0] frame_length;
    logic      [       PORT_W-1:0] frame_src_port;
    ptp_time_t                     frame_ts;
    elapsed_t                      frame_elapsed;
    edit_t                         frame_edit;
    logic                          start_ok;
    logic                          permit_fail;
    logic                          permit_hold;
    logic                          mac_start;
    logic      [              1:0] defer_push;
    cell_t     [              1:0] defer_push_cell;
    logic      [              1:0][NB_W-1:0] defer_push_bank;
    logic      [              3:0] defer_push_copies;
    logic                          defer_room;
    logic      [ WORD_INDEX_W-1:0] word_index;
    logic      [             63:0] word_lo;
    logic      [             31:0] word_hi;
    logic                          word_lo_present;
    logic                          word_hi_present;
    logic                          in_frame;
    logic                          held;
    logic      [FRAME_CELLS_W-1:0] cells_consumed;
    logic                          frame_done;
    logic                          edit_valid;
    logic                          edit_ready;
    logic      [             63:0] edit_data;
    logic      [              7:0] edit_keep;
    logic                          edit_sop;
    logic                          edit_eop;
    tx_meta_t                      edit_meta;

    localparam int LINE = (r == HOST_CHANNEL) ? NUM_PORTS : r / 2;

    assign channel_in_frame[r] = in_frame;

    // A frame has started once its MAC takes the sop beat. The R-TAG stage takes the sop beat of
    // a frame marked for strip a cycle before the MAC does, and such a frame counts from there,
    // or the pick behind a short one would come a cycle too late for the transmit gap.
    logic sop_taken;
    logic strip_marked;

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

    assign sop_taken = (mac_taken[r] && mac_sop[r])
        || (edit_valid && edit_ready && edit_sop && strip_marked);

    nt_egress_reader #(
        .NUM_BANKS  (NUM_BANKS),
        .START_CELLS(START_CELLS),
        .PREEMPTABLE(KIND == 1),
        .KEY_W      (KEY_W)
    ) u_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .load           (sched_load[DEST][KIND]),
        .load_desc      (sched_desc[DEST]),
        .load_index     (sched_index[DEST]),
        .load_class     (sched_class[DEST]),
        .load_discard   (sched_discard[DEST]),
        .load_fresh     (enq_fresh[DEST]),
        .port_idle      (line_idle[LINE]),
        .want_frame     (want_frame[r]),
        .want_discard   (want_discard[r]),
        .take_pick      (take_pick[r]),
        .req_valid      (reader_req_valid[r]),
        .req_cell       (reader_req_cell[r]),
        .req_key        (reader_req_key[r]),
        .req_copies     (reader_req_copies[r]),
        .grant          (reader_grant[r]),
        .rsp_hit        (reader_rsp_hit[r]),
        .rsp_data       (bank_rd.rsp_data),
        .rsp_link       (bank_rd.rsp_link),
        .credit_valid   (credit_valid[r]),
        .credit_class   (credit_class[r]),
        .credit_cells   (credit_cells[r]),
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
        .start_valid    (start_valid[r]),
        .start_index    (start_index[r]),
        .permit_fail    (permit_fail),
        .permit_hold    (permit_hold),
        .withdrawing    (withdrawing[r]),
        .return_valid   (return_valid[r]),
        .return_frames  (return_frames[r]),
        .return_class   (return_class[r]),
        .return_index   (return_index[r]),
        .return_length  (return_length[r]),
        .return_done    (return_done[r]),
        .read_counts    (read_counts[r]),
        .defer_push     (defer_push),
        .defer_cell     (defer_push_cell),
        .defer_bank     (defer_push_bank),
        .defer_copies   (defer_push_copies),
        .defer_room     (defer_room)
    );

    assign mac_start = mac_taken[r] && mac_sop[r];

    nt_egress_defer #(
        .BANK_INDEX_W(NB_W),
        .FRAME_SLOTS(RING_SLOTS)
    ) u_defer (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (defer_push),
        .push_cell  (defer_push_cell),
        .push_bank  (defer_push_bank),
        .push_copies(defer_push_copies),
        .head_valid (defer_valid[r]),
        .head_cell  (defer_cell[r]),
        .head_bank  (defer_bank[r]),
        .head_copies(defer_copies[r]),
        .take       (defer_take[r]),
        .room       (defer_room)
    );

    nt_egress_edit #(
        .DEST_PORT(DEST)
    ) u_edit (
        .clk            (clk),
        .rst_n          (rst_n),
        .remark         (remark[DEST]),
        .frame_valid    (frame_valid),
        .frame_length   (frame_length),
        .frame_src_port (frame_src_port),
        .frame_ts       (frame_ts),
        .frame_elapsed  (frame_elapsed),
        .frame_edit     (frame_edit),
        .start_ok       (start_ok),
        .withdraw       (withdrawing[r]),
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
      assign edit_ready = tx.ready[r];
      assign tx_valid[r] = edit_valid;
      assign tx_data[r] = edit_data;
      assign tx_keep[r] = edit_keep;
      assign tx_sop[r] = edit_sop;
      assign tx_eop[r] = edit_eop;
      assign tx_meta[r] = edit_meta;
    end else begin : g_rtag
      nt_egress_rtag #(
          .DEST_PORT(DEST)
      ) u_rtag (
          .clk      (clk),
          .rst_n    (rst_n),
          .withdraw (withdrawing[r]),
          .in_valid (edit_valid),
          .in_ready (edit_ready),
          .in_data  (edit_data),
          .in_keep  (edit_keep),
          .in_sop   (edit_sop),
          .in_eop   (edit_eop),
          .in_meta  (edit_meta),
          .out_valid(tx_valid[r]),
          .out_ready(tx.ready[r]),
          .out_data (tx_data[r]),
          .out_keep (tx_keep[r]),
          .out_sop  (tx_sop[r]),
          .out_eop  (tx_eop[r]),
          .out_meta (tx_meta[r])
      );
    end

    assign credit_port[r] = PORT_W'(DEST);

    nt_sched_track u_track (
        .clk         (clk),
        .rst_n       (rst_n),
        .load        (sched_load[DEST][KIND]),
        .load_class  (sched_class[DEST]),
        .load_discard(sched_discard[DEST]),
        .taken       (mac_taken[r]),
        .taken_eop   (mac_eop[r]),
        .undo        (return_done[r]),
        .undo_frames (return_frames[r]),
        .head_class  (channel_class[r]),
        .sending     (channel_sending[r]),
        .held_classes(channel_held[r])
    );

    // The guard band test again at the MAC's start. A sop beat offered without it is withdrawn
    // in the next cycle, and the permit is held low in that cycle so that the MAC cannot take it.
    if (r == HOST_CHANNEL) begin : g_host_start
      logic unused_held;

      assign unused_held = ^{channel_held[r], mac_bytes[r], mac_meta[r], permit_hold};
      assign mac_start_ok[r] = 1'b1;
      assign permit_fail = 1'b0;
    end else begin : g_start
      logic [DUR_W-1:0] start_duration;
      logic             permit;

      assign start_duration = wire_duration(mac_meta[r].length, START_EXTRA_BYTES);
      assign permit = gate_open[DEST][channel_class[r]]
          && fits(start_duration, gate_close[DEST][channel_class[r]]);
      assign mac_start_ok[r] = permit && !permit_hold;
      assign permit_fail = tx.valid[r] && tx.sop[r] && !permit;
    end
  end

  assign tx.valid = tx_valid;
  assign tx.data = tx_data;
  assign tx.keep = tx_keep;
  assign tx.sop = tx_sop;
  assign tx.eop = tx_eop;
  // no egress stage marks a frame bad, and an underrun shows as valid low
  assign tx.err = '0;
  assign tx.meta = tx_meta;

  // beats as the MACs take them, for the shaper, the start permit and overrun
  assign mac_taken = tx.valid & tx.ready;
  assign mac_sop = tx.sop;
  assign mac_eop = tx.eop;
  assign mac_meta = tx.meta;
  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_mac_bytes
    assign mac_bytes[r] = tx.eop[r] ? bytes_of_keep(tx.keep[r]) : 4'd8;
  end
  assign tx.start_ok = mac_start_ok;

  assign credit.valid = credit_valid;
  assign credit.port = credit_port;
  assign credit.tclass = credit_class;
  assign credit.cells = credit_cells;

  // idle time of every port's transmit line, the host's last
  for (genvar p = 0; p <= NUM_PORTS; p++) begin : g_idle
    logic              busy;
    logic [IDLE_W-1:0] idle_count;

    if (p == NUM_PORTS) begin : g_host
      assign busy = channel_in_frame[HOST_CHANNEL];
    end else begin : g_port
      assign busy = channel_in_frame[2*p] || channel_in_frame[2*p+1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || busy) begin
        idle_count <= '0;
        line_idle[p] <= 1'b0;
      end else begin
        if (idle_count != IDLE_W'(IDLE_CYCLES)) begin
          idle_count <= idle_count + 1'b1;
        end
        line_idle[p] <= idle_count == IDLE_W'(IDLE_CYCLES);
      end
    end
  end

  // bank read arbitration and read counts
  logic [NUM_BANKS-1:0][NUM_CHANNELS-1:0] defer_grant;

  always_comb begin
    defer_take = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      defer_take = defer_take | defer_grant[b];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [             3:0] bank_copies;
    logic [READ_COUNT_W-1:0] bank_served;
    logic [NUM_CHANNELS-1:0] counting_grant;
    logic [READ_COUNT_W-1:0] counting_served;
    logic                    counting_read;
    logic                    held_read;
    logic                    defer_slot;
    logic [NUM_CHANNELS-1:0] defer_asking;
    logic                    count_valid;
    cell_t                   count_cell;
    logic [             3:0] count_copies;
    logic [READ_COUNT_W-1:0] count_served;
    logic                    unused_served;

    // A read counts only the readers whose frames have started. The others count the cell when
    // the editor releases it, in a cycle whose bank read counts nothing. Such a cycle also
    // follows no held bank cycle, because the buffer's free port takes a return three cycles
    // after one.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counting_grant <= '0;
        held_read <= 1'b0;
      end else begin
        counting_grant <= bank_grant[b] & read_counts;
        held_read <= bank_rd.hold[b];
      end
    end

    always_comb begin
      counting_served = '0;
      for (int r = 0; r < NUM_CHANNELS; r++) begin
        counting_served = counting_served + READ_COUNT_W'(counting_grant[r]);
      end
    end

    assign counting_read = counting_grant != '0;
    assign defer_slot = count_clear_done && !counting_read && !held_read;
    assign unused_served = ^bank_served;

    // the lowest channel first
    always_comb begin
      for (int r = 0; r < NUM_CHANNELS; r++) begin
        defer_asking[r] = defer_valid[r] && defer_bank[r] == NB_W'(b);
      end
      defer_grant[b] = '0;
      for (int r = NUM_CHANNELS - 1; r >= 0; r--) begin
        if (defer_slot && defer_asking[r]) begin
          defer_grant[b] = '0;
          defer_grant[b][r] = 1'b1;
        end
      end
    end

    always_comb begin
      count_valid = counting_read;
      count_cell = bank_cell[b];
      count_copies = bank_copies;
      count_served = counting_served;
      for (int r = 0; r < NUM_CHANNELS; r++) begin
        if (defer_grant[b][r]) begin
          count_valid = 1'b1;
          count_cell = defer_cell[r];
          count_copies = defer_copies[r];
          count_served = READ_COUNT_W'(1);
        end
      end
    end

    nt_egress_bank_arb #(
        .NUM_READERS(NUM_CHANNELS),
        .KEY_W      (KEY_W),
        .SERVED_W   (READ_COUNT_W)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable     (count_clear_done && !bank_rd.hold[b]),
        .req_valid  (bank_req_valid[b]),
        .req_cell   (bank_req_cell[b]),
        .req_key    (bank_req_key[b]),
        .req_copies (reader_req_copies),
        .grant      (bank_grant[b]),
        .bank_valid (bank_valid[b]),
        .bank_cell  (bank_cell[b]),
        .bank_copies(bank_copies),
        .bank_served(bank_served),
        .rsp_hit    (bank_rsp_hit[b])
    );

    nt_egress_read_count #(
        .CELLS_PER_BANK(CELLS_PER_BANK)
    ) u_count (
        .clk        (clk),
        .rst_n      (rst_n),
        .read_valid (count_valid),
        .read_cell  (count_cell),
        .read_copies(count_copies),
        .read_served(count_served),
        .free_valid (free_valid[b]),
        .free_cell  (free_cell[b]),
        .clear_done (bank_clear_done[b])
    );
  end

  assign bank_rd.req_valid = bank_valid;
  assign bank_rd.req_cell = bank_cell;
  assign free.valid = free_valid;
  assign free.cell_index = free_cell;
  assign count_clear_done = &bank_clear_done;

  // the block is cleared once the read counts and every admin gate list are
  assign clear_done = count_clear_done && admin_clearing == '0;

  // counter events
  always_comb begin
    cnt_ev = '0;
    for (int q = 0; q < MAX_DEST; q++) begin
      cnt_ev[q].inc[CNT_DROP_LINK] = drop_link[q];
      cnt_ev[q].inc[CNT_TX_OVERRUN] = tx_overrun[q];
    end
  end

endmodule
