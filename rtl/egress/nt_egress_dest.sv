module nt_egress_dest
  import nt_pkg::*;
  import nt_mm_pkg::*;
  import nt_sched_pkg::*;
#(
    parameter int DEST = 0,
    parameter int GCL_DEPTH = 64,
    parameter int DESC_COUNT = DESC_PER_PORT,
    localparam int DESC_INDEX_W = $clog2(DESC_COUNT)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       tx_enable,
    input  logic                     [NUM_CLASSES-1:0] preemptable_classes,
    input  logic                                       link_fault,
    input  preempt_state_t                             preempt_state,
           nt_time_if.sink                             time_in,
           nt_enq_if.sink                              enq,
    output logic                                       desc_avail,
           nt_egress_gate_if.gates                     gate,
           nt_egress_channel_if.dest                   express,
           nt_egress_channel_if.dest                   preemptable,
    output logic                                       drop_link,
    output logic                                       tx_overrun
);

  logic    [ NUM_CLASSES-1:0]                   class_ready;
  logic    [ NUM_CLASSES-1:0]                   class_queued;
  logic                                         pop_valid;
  tclass_t                                      pop_class;
  desc_t                                        pop_desc;
  logic    [             1:0]                   dest_want_frame;
  logic    [             1:0]                   dest_want_discard;
  logic    [             1:0]                   dest_take_pick;
  logic    [             1:0]                   dest_withdrawing;
  logic    [             1:0]                   dest_start_valid;
  logic    [             1:0][DESC_INDEX_W-1:0] dest_start_index;
  logic    [             1:0]                   dest_return_valid;
  logic                                         return_second;
  logic                                         return_apply;
  logic                                         return_busy;
  logic                                         pop_commit;
  logic    [       DUR_W-1:0]                   head_duration      [NUM_CLASSES];
  logic    [ NUM_CLASSES-1:0]                   class_eligible;
  logic                                         discarding;
  logic                                         preemptable_picked;

  // scheduler handoff
  logic    [             1:0]                   sched_load;
  logic    [             1:0]                   sched_peek;
  desc_t                                        sched_desc;
  logic    [DESC_INDEX_W-1:0]                   sched_index;
  tclass_t                                      sched_class;
  logic                                         sched_discard;
  logic                                         enq_fresh;

  // The host has one reader, which the block connects to both places, so only the express place
  // is driven and read.
  if (DEST == HOST_PORT) begin : g_host
    logic unused_load;

    assign unused_load = ^{sched_load[1], sched_peek[1]};
    assign dest_want_frame   = {1'b0, express.want_frame};
    assign dest_want_discard = {1'b0, express.want_discard};
    assign dest_take_pick    = {1'b0, express.take_pick};
    assign dest_withdrawing  = {1'b0, express.withdrawing};
    assign dest_start_valid  = {1'b0, express.start_valid};
    assign dest_start_index  = {DESC_INDEX_W'(0), express.start_index};
    assign dest_return_valid = {1'b0, express.return_valid};
    assign express.return_done = return_apply;

    assign express.gate_open = '0;
    assign express.gate_close = '0;
  end else begin : g_port
    assign dest_want_frame   = {preemptable.want_frame, express.want_frame};
    assign dest_want_discard = {preemptable.want_discard, express.want_discard};
    assign dest_take_pick    = {preemptable.take_pick, express.take_pick};
    assign dest_withdrawing  = {preemptable.withdrawing, express.withdrawing};
    assign dest_start_valid  = {preemptable.start_valid, express.start_valid};
    assign dest_start_index  = {preemptable.start_index, express.start_index};
    assign dest_return_valid = {preemptable.return_valid, express.return_valid};
    assign express.return_done = return_apply && !return_second;
    assign preemptable.return_done = return_apply && return_second;

    assign preemptable.load = sched_load[1];
    assign preemptable.peek = sched_peek[1];
    assign preemptable.desc = sched_desc;
    assign preemptable.index = sched_index;
    assign preemptable.tclass = sched_class;
    assign preemptable.discard = sched_discard;
    assign preemptable.fresh = enq_fresh;
    assign preemptable.discarding = discarding;
  end

  // the express place is driven alike for the host and a network port
  assign express.load = sched_load[0];
  assign express.peek = sched_peek[0];
  assign express.desc = sched_desc;
  assign express.index = sched_index;
  assign express.tclass = sched_class;
  assign express.discard = sched_discard;
  assign express.fresh = enq_fresh;
  assign express.discarding = discarding;

  // a reader hands back its unstarted frames while frames reaching the head are discarded
  assign discarding = link_fault && tx_enable;

  // one reader's frames go back at a time, the express reader's first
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
      alone_one_ago <= enq.valid && enq.dest[DEST] && class_queued == '0;
      alone_two_ago <= alone_one_ago;
    end
  end

  assign enq_fresh = alone_two_ago;

  nt_egress_queue #(
      .DESC_COUNT(DESC_COUNT)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enq_valid     (enq.valid && enq.dest[DEST]),
      .enq_class     (enq.tclass[DEST]),
      .enq_desc      (enq.desc),
      .desc_avail    (desc_avail),
      .class_ready   (class_ready),
      .class_queued  (class_queued),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .pop_commit    (pop_commit),
      .pop_discard   (sched_discard),
      .pop_desc      (pop_desc),
      .pop_desc_index(sched_index),
      .head_duration (head_duration),
      .start_valid   (dest_start_valid),
      .start_index   (dest_start_index),
      .return_valid  (dest_return_valid != '0),
      .return_frames (return_second ? preemptable.return_frames : express.return_frames),
      .return_class  (return_second ? preemptable.return_class : express.return_class),
      .return_index  (return_second ? preemptable.return_index : express.return_index),
      .return_length (return_second ? preemptable.return_length : express.return_length),
      .return_apply  (return_apply)
  );

  if (DEST == HOST_PORT) begin : g_host_eligible
    logic unused_duration;
    logic unused_queued;

    assign unused_duration = ^{head_duration[0], head_duration[1], head_duration[2],
                               head_duration[3], head_duration[4], head_duration[5],
                               head_duration[6], head_duration[7]};
    assign class_eligible = '1;
    assign tx_overrun = 1'b0;
    assign unused_queued = ^{class_queued, preempt_state, preemptable_picked};
  end else begin : g_gates
    logic       [            1:0]      beat_valid;
    tclass_t    [            1:0]      beat_class;
    logic       [            1:0][3:0] beat_bytes;
    logic       [            1:0]      beat_sop;
    logic       [            1:0]      beat_eop;
    logic       [            1:0]      channel_sending;
    logic       [NUM_CLASSES-1:0]      credit_ok;
    credit_t    [NUM_CLASSES-1:0]      class_credit;
    time_left_t [NUM_CLASSES-1:0]      gate_close;
    logic       [NUM_CLASSES-1:0]      gate_was_open;
    logic       [NUM_CLASSES-1:0]      sending_classes;

    nt_gate_list #(
        .GCL_DEPTH(GCL_DEPTH)
    ) u_gates (
        .clk            (clk),
        .rst_n          (rst_n),
        .now            (time_in.now),
        .step           (time_in.step_ns),
        .step_next      (time_in.step_ns_next),
        .jump           (time_in.jump),
        .admin          (gate.admin),
        .config_change  (gate.config_change),
        .gcl_write      (gate.gcl_write),
        .gcl_index      (gate.gcl_index),
        .gcl_entry      (gate.gcl_entry),
        .window_load    (gate.window_load),
        .window_index   (gate.window_index),
        .admin_entry    (gate.admin_entry),
        .gate_open      (gate.open),
        .close          (gate_close),
        .hold           (gate.hold),
        .swap           (gate.swap),
        .admin_pending  (gate.admin_pending),
        .running        (gate.running),
        .oper_index     (gate.oper_index),
        .oper_cycle_time(gate.oper_cycle_time),
        .admin_clearing (gate.admin_clearing)
    );

    assign express.gate_open = gate.open;
    assign express.gate_close = gate_close;
    assign preemptable.gate_open = gate.open;
    assign preemptable.gate_close = gate_close;

    // the express MAC's beats first
    assign beat_valid = {preemptable.beat_taken, express.beat_taken};
    assign beat_class = {preemptable.head_class, express.head_class};
    assign beat_bytes = {preemptable.beat_bytes, express.beat_bytes};
    assign beat_sop = {preemptable.beat_sop, express.beat_sop};
    assign beat_eop = {preemptable.beat_eop, express.beat_eop};
    assign channel_sending = {preemptable.sending, express.sending};

    nt_sched_cbs u_cbs (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (gate.cbs),
        .gate_open (gate.open),
        .active    (class_queued | express.held | preemptable.held),
        .beat_valid(beat_valid),
        .beat_class(beat_class),
        .beat_bytes(beat_bytes),
        .beat_eop  (beat_eop),
        .credit_ok (credit_ok),
        .credit    (class_credit)
    );

    // An express frame can wait at its MAC for the preemptable MAC. While that MAC may hold the
    // line, an express class must also fit its close less the wait. The close less the wait is
    // formed from the close of the cycle before, less that cycle's step, so no add sits in front of
    // the compare. It is late only where the close moves, which for a gate that opens only delays
    // the pick.
    logic                         hold_in_effect;
    logic                         preemptable_pending;
    logic                         preemptable_may_hold;
    logic       [      DUR_W-1:0] wait_next;
    time_left_t [NUM_CLASSES-1:0] wait_close;

    assign hold_in_effect = preempt_state.hold && gate.hold;
    assign preemptable_pending = preemptable_picked || preemptable.held != '0;
    assign preemptable_may_hold = preempt_state.sending || (preemptable_pending && !hold_in_effect);
    assign wait_next = (preempt_state.whole || !preempt_state.active) ? WHOLE_WAIT_NS : cut_wait_ns(
        preempt_state.add_frag_size
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_close <= {NUM_CLASSES{TIME_NEVER}};
      end else begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          wait_close[c].infinite <= gate_close[c].infinite;
          wait_close[c].left <= sum_less_step(
              gate_close[c].left, -signed'(TIME_W'(wait_next)), time_in.step_ns
          );
        end
      end
    end

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      logic express_wait;

      assign express_wait = preemptable_may_hold && !preemptable_classes[c];
      assign class_eligible[c] = link_fault || (gate.open[c] && credit_ok[c] && fits(
          head_duration[c], gate_close[c]
      ) && (!express_wait || fits(
          head_duration[c], wait_close[c]
      )));
      assign gate.credit[c] = 32'(class_credit[c] >>> CREDIT_FRAC);
    end

    // a gate that closes on a frame of its class still on the wire
    always_comb begin
      sending_classes = '0;
      for (int m = 0; m < 2; m++) begin
        if (channel_sending[m] || (beat_valid[m] && beat_sop[m] && !beat_eop[m])) begin
          sending_classes[beat_class[m]] = 1'b1;
        end
      end
    end

    // The event leaves from a register, a cycle after the close, because the beats come from the
    // channels in the same cycle and the event goes on to the counters.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gate_was_open <= '1;
        tx_overrun <= 1'b0;
      end else begin
        gate_was_open <= gate.open;
        tx_overrun <= |(gate_was_open & ~gate.open & sending_classes);
      end
    end
  end

  nt_sched #(
      .HAS_PREEMPTABLE(DEST != HOST_PORT)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .tx_enable          (tx_enable),
      .preemptable_classes(preemptable_classes),
      .link_fault         (link_fault),
      .class_ready        (class_ready),
      .class_eligible     (class_eligible),
      .express_held       (express.held),
      .preemptable_held   (DEST == HOST_PORT ? '0 : preemptable.held),
      .pop_valid          (pop_valid),
      .pop_class          (pop_class),
      .pop_commit         (pop_commit),
      .pop_desc           (pop_desc),
      .want_frame         (dest_want_frame),
      .want_discard       (dest_want_discard),
      .take_pick          (dest_take_pick),
      .flushing           (dest_withdrawing),
      .return_busy        (return_busy),
      .load               (sched_load),
      .peek               (sched_peek),
      .load_desc          (sched_desc),
      .load_class         (sched_class),
      .load_discard       (sched_discard),
      .drop_link          (drop_link),
      .preemptable_picked (preemptable_picked)
  );

endmodule
