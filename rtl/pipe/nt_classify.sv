module nt_classify
  import nt_pkg::*;
  import nt_classify_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int STREAM_TABLE_SIZE = 4096,
    parameter int METER_COUNT = 1024,
    parameter int FRER_HISTORY = 32,
    parameter int GCL_DEPTH = 64,
    // kept for the port list of the top level
    /* verilator lint_off UNUSEDPARAM */
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // every unit reads its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           nt_time_if.sink                     time_in,
           nt_req_if.sink                      req,
           nt_verdict_if.source                verdict,
           nt_admit_if.client                  admit,
           nt_enq_if.source                    enq,
           nt_tbl_cmd_if.server                tbl,
           nt_reg_bus_if.device                stream_bus,
           nt_reg_bus_if.device                filter_bus,
           nt_reg_bus_if.device                meter_bus,
           nt_reg_bus_if.device                frer_bus,
    output logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] irq_event,
    output family_ev_t        [FAMILY_NUM-1:0] family_ev,
    output family_ev_t                         recovery_individual_ev,
    output port_cnt_ev_t        [MAX_DEST-1:0] cnt_ev,
    output logic                               clear_done
);

  localparam int REC_W = $bits(pipe_rec_t);
  localparam int DECISION_W = $bits(decision_t);
  // frame octets from PTP octet 0 to the end of the correction field
  localparam int PTP_CORRECTION_END = 16;

  typedef struct packed {
    pipe_rec_t  rec;
    mac_addr_t  da;
    mac_addr_t  sa;
    logic       tag_present;
    vid_t       tag_vid;
    logic [2:0] tag_pcp;
    logic       tag_dei;
  } pick_rec_t;

  // arbitration
  logic               pick_valid;
  ingress_req_t       pick_req;
  maint_op_t          op;
  logic               stream_rsp_valid;
  tbl_rsp_t           stream_rsp;
  logic               filter_rsp_valid;
  tbl_rsp_t           filter_rsp;
  logic               meter_rsp_valid;
  tbl_rsp_t           meter_rsp;
  logic               frer_rsp_valid;
  tbl_rsp_t           frer_rsp;
  logic               stream_clear_done;
  logic               filter_clear_done;
  logic               meter_clear_done;
  logic               frer_clear_done;
  logic               stream_hit;
  stream_result_t     stream_result;
  logic               meter_early_valid;
  logic [METER_W-1:0] meter_early_index;
  logic               fdb_rsp_valid;
  tbl_rsp_t           fdb_rsp;
  logic               vlan_rsp_valid;
  tbl_rsp_t           vlan_rsp;
  logic               fdb_clear_done;
  logic               vlan_clear_done;

  // stage records
  logic               s1_valid;
  pick_rec_t          s1;
  maint_op_t          s1_op;
  /* verilator lint_off UNUSEDSIGNAL */
  port_cfg_t          s1_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               s1_learn;
  logic               s1_bypass;
  vid_t               frame_vid;
  logic         [2:0] frame_pcp;
  logic               frame_dei;
  pipe_rec_t          c1_rec;
  logic               s2_valid;
  pipe_rec_t          s2_rec;
  logic               s4_valid;
  pipe_rec_t          s4_rec;
  pipe_rec_t          c4_rec;
  logic               vlan_frame_drop;
  logic               vlan_drop;
  port_mask_t         vlan_member;
  port_mask_t         vlan_untagged;
  logic               da_hit;
  port_mask_t         da_mask;
  logic               s7_valid;
  pipe_rec_t          s7_rec;
  pipe_rec_t          c7_rec;
  logic               s10_valid;
  pipe_rec_t          s10_rec;
  logic               s12_valid;
  pipe_rec_t          s12_rec;
  logic               s13_valid;
  pipe_rec_t          s13_rec;
  logic               s14_valid;
  decision_t          s14;
  logic               s16_valid;
  decision_t          s16;
  port_mask_t         admitted;
  logic               admission_refused;

  nt_ingress_arb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .pick_valid(pick_valid),
      .pick_req  (pick_req)
  );

  nt_maint_sched u_maint (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .init_done     (clear_done),
      .slot_free     (!pick_valid),
      .tbl           (tbl),
      .op            (op),
      .fdb_rsp_valid (fdb_rsp_valid),
      .fdb_rsp       (fdb_rsp),
      .vlan_rsp_valid(vlan_rsp_valid),
      .vlan_rsp      (vlan_rsp),
      .unit_rsp_valid({frer_rsp_valid, meter_rsp_valid, filter_rsp_valid, stream_rsp_valid}),
      .unit_rsp      ({frer_rsp, meter_rsp, filter_rsp, stream_rsp})
  );

  // cycle 0: the picked request or the maintenance operation of the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_op <= '0;
    end else begin
      s1_valid <= pick_valid;
      s1_op <= op;
    end
  end

  always_ff @(posedge clk) begin
    s1.rec <= '0;
    s1.rec.channel <= pick_req.channel;
    s1.rec.port <= pick_req.port;
    s1.rec.frame <= pick_req.frame;
    s1.rec.length <= pick_req.status.length;
    s1.rec.ts <= pick_req.ts;
    s1.rec.elapsed <= pick_req.elapsed;
    s1.rec.host <= pick_req.host;
    s1.rec.rx_error <= pick_req.status.err != RX_OK;
    s1.rec.nobuf <= pick_req.frame.nobuf;
    s1.rec.directed <= pick_req.port == PORT_W'(HOST_PORT) && pick_req.host.directed != '0;
    s1.rec.link_local <= pick_req.parse.da[47:4] == 44'h0180_C200_000;
    s1.rec.ptp <= pick_req.parse.ptp;
    s1.rec.stag_in <= pick_req.parse.stag;
    // one-step event messages on the event port are the ones the transparent clock corrects
    s1.rec.ptp_event <= pick_req.parse.ptp && pick_req.parse.ptp_msg_type < 4'd4
        && !pick_req.parse.ptp_two_step
        && (!pick_req.parse.ptp_udp || pick_req.parse.l4_dport == 16'd319);
    s1.rec.ptp_udp <= pick_req.parse.ptp_udp;
    s1.rec.ptp_ipv6 <= pick_req.parse.ptp_udp && pick_req.parse.ipv6;
    s1.rec.ptp_offset <= pick_req.parse.ptp_offset;
    s1.rec.ptp_trailer <= pick_req.parse.ptp_trailer;
    s1.rec.arrival <= pick_req.arrival;
    s1.rec.rtag_in <= pick_req.parse.rtag;
    s1.rec.rtag_seq <= pick_req.parse.rtag_seq;
    s1.rec.color <= COLOR_GREEN;
    s1.rec.drop_reason <= DROP_NONE;
    s1.da <= pick_req.parse.da;
    s1.sa <= pick_req.parse.sa;
    // an S-tag first makes the frame untagged for forwarding
    s1.tag_present <= pick_req.parse.ctag && !pick_req.parse.stag;
    s1.tag_vid <= pick_req.parse.vid;
    s1.tag_pcp <= pick_req.parse.pcp;
    s1.tag_dei <= pick_req.parse.dei;
  end

  // cycle 1: VLAN classification, set indices, learning rules known so far
  assign s1_cfg = port_config(cfg, s1.rec.port);

  // directed and trapped frames pass the per-stream stages untouched
  assign s1_bypass = s1.rec.directed || s1.rec.link_local || (s1.rec.ptp && s1_cfg.trap_ptp);
  assign s1_learn = s1.rec.port < PORT_W'(NUM_PORTS) && s1_cfg.learn_enable &&
      cfg.fdb_learn_enable && !s1.sa[40] && !s1.rec.rx_error && !s1.rec.nobuf &&
      !s1.rec.link_local && !(s1.rec.ptp && s1_cfg.trap_ptp);

  nt_vlan #(
      .NUM_PORTS(NUM_PORTS)
  ) u_vlan (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .in_valid    (s1_valid),
      .in_port     (s1.rec.port),
      .in_tagged   (s1.tag_present),
      .in_tag_vid  (s1.tag_vid),
      .in_tag_pcp  (s1.tag_pcp),
      .in_tag_dei  (s1.tag_dei),
      .in_directed (s1.rec.directed),
      .frame_vid   (frame_vid),
      .frame_pcp   (frame_pcp),
      .frame_dei   (frame_dei),
      .in_op       (s1_op),
      .frame_drop  (vlan_frame_drop),
      .out_drop    (vlan_drop),
      .out_member  (vlan_member),
      .out_untagged(vlan_untagged),
      .rsp_valid   (vlan_rsp_valid),
      .rsp         (vlan_rsp),
      .clear_done  (vlan_clear_done)
  );

  nt_fdb u_fdb (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (s1_valid),
      .in_port   (s1.rec.port),
      .in_vid    (frame_vid),
      .in_da     (s1.da),
      .in_sa     (s1.sa),
      .in_learn  (s1_learn),
      .in_op     (s1_op),
      .vlan_drop (vlan_frame_drop),
      .commit_discard(s10_valid && s10_rec.discard),
      .da_hit    (da_hit),
      .da_mask   (da_mask),
      .rsp_valid (fdb_rsp_valid),
      .rsp       (fdb_rsp),
      .clear_done(fdb_clear_done)
  );

  assign clear_done = fdb_clear_done && vlan_clear_done && stream_clear_done &&
      filter_clear_done && meter_clear_done && frer_clear_done;

  always_comb begin
    c1_rec = s1.rec;
    c1_rec.tagged_in = s1.tag_present;
    c1_rec.vid = frame_vid;
    c1_rec.pcp = frame_pcp;
    c1_rec.dei = frame_dei;
    c1_rec.stream_bypass = s1_bypass;
    // only a frame that holds the whole correction field is corrected, checked here to keep the
    // compare off the pick path
    c1_rec.ptp_event = s1.rec.ptp_event && (LEN_W + 1)'(s1.rec.length)
        >= (LEN_W + 1)'(s1.rec.ptp_offset) + (LEN_W + 1)'(PTP_CORRECTION_END);
  end

  // cycles 2 and 3: table reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_rec <= c1_rec;
  end

  nt_pipe_delay #(
      .WIDTH(REC_W),
      .DEPTH(2)
  ) u_lookup_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid),
      .in_data  (s2_rec),
      .out_valid(s4_valid),
      .out_data (s4_rec)
  );

  // cycle 4: lookup results join the record
  // A discarded frame carries its flag to the later stages, so it takes no meter tokens and marks
  // no sequence number as seen.
  always_comb begin
    c4_rec = s4_rec;
    c4_rec.vlan_drop = vlan_drop;
    c4_rec.member = vlan_member;
    c4_rec.untagged = vlan_untagged;
    c4_rec.da_hit = da_hit;
    c4_rec.da_mask = da_mask;
    c4_rec.discard = s4_rec.rx_error || s4_rec.nobuf || vlan_drop;
  end

  // cycles 0 to 6: stream identification, beside the forwarding lookups
  nt_stream_id #(
      .NUM_PORTS        (NUM_PORTS),
      .STREAM_TABLE_SIZE(STREAM_TABLE_SIZE)
  ) u_stream_id (
      .clk       (clk),
      .rst_n     (rst_n),
      .bus       (stream_bus),
      .in_valid  (pick_valid),
      .in_req    (pick_req),
      .op        (op),
      .maint_slot(!pick_valid),
      .in_vid    (frame_vid),
      .rsp_valid (stream_rsp_valid),
      .rsp       (stream_rsp),
      .out_hit   (stream_hit),
      .out_result(stream_result),
      .irq_table (irq_event[nt_regs_pkg::IRQ_STREAM_TABLE]),
      .clear_done(stream_clear_done)
  );

  nt_pipe_delay #(
      .WIDTH(REC_W),
      .DEPTH(3)
  ) u_stream_id_stages (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_valid),
      .in_data  (c4_rec),
      .out_valid(s7_valid),
      .out_data (s7_rec)
  );

  always_comb begin
    c7_rec = s7_rec;
    c7_rec.stream_hit = stream_hit && !s7_rec.stream_bypass;
    c7_rec.stream = stream_result;
  end

  // cycles 7 to 9: stream filter and gate
  nt_filter_gate #(
      .METER_COUNT(METER_COUNT),
      .GCL_DEPTH  (GCL_DEPTH)
  ) u_filter_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .bus              (filter_bus),
      .time_in          (time_in),
      .op               (op),
      .maint_slot       (!pick_valid),
      .rsp_valid        (filter_rsp_valid),
      .rsp              (filter_rsp),
      .in_valid         (s7_valid),
      .in_rec           (c7_rec),
      .out_valid        (s10_valid),
      .out_rec          (s10_rec),
      .meter_early_valid(meter_early_valid),
      .meter_early_index(meter_early_index),
      .late_valid       (s13_valid),
      .late_rec         (s13_rec),
      .filter_ev        (family_ev[FAMILY_FILTER]),
      .irq_swap         (irq_event[nt_regs_pkg::IRQ_STREAM_GATE_SWAP]),
      .irq_error        (irq_event[nt_regs_pkg::IRQ_STREAM_GATE_ERROR]),
      .clear_done       (filter_clear_done)
  );

  // cycles 10 and 11: flow meter
  nt_meter #(
      .METER_COUNT(METER_COUNT)
  ) u_meter (
      .clk        (clk),
      .rst_n      (rst_n),
      .bus        (meter_bus),
      .op         (op),
      .maint_slot (!pick_valid),
      .rsp_valid  (meter_rsp_valid),
      .rsp        (meter_rsp),
      .early_valid(meter_early_valid),
      .early_index(meter_early_index),
      .in_valid   (s10_valid),
      .in_rec     (s10_rec),
      .out_valid  (s12_valid),
      .out_rec    (s12_rec),
      .meter_ev   (family_ev[FAMILY_METER]),
      .clear_done (meter_clear_done)
  );

  // cycle 12: frame replication and elimination, after the meter's verdict
  nt_frer #(
      .FRER_HISTORY(FRER_HISTORY)
  ) u_frer (
      .clk          (clk),
      .rst_n        (rst_n),
      .bus          (frer_bus),
      .op           (op),
      .maint_slot   (!pick_valid),
      .rsp_valid    (frer_rsp_valid),
      .rsp          (frer_rsp),
      .early_valid  (s7_valid),
      .early_rec    (c7_rec),
      .in_valid     (s12_valid),
      .in_rec       (s12_rec),
      .out_valid    (s13_valid),
      .out_rec      (s13_rec),
      .recovery_ev  (family_ev[FAMILY_RECOVERY]),
      .individual_ev(recovery_individual_ev),
      .seqgen_ev    (family_ev[FAMILY_SEQGEN]),
      .irq_latent   (irq_event[nt_regs_pkg::IRQ_FRER_LATENT]),
      .clear_done   (frer_clear_done)
  );

  // egress interrupt causes come from the egress block
  assign irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_SWAP] = 1'b0;
  assign irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_ERROR] = 1'b0;
  assign irq_event[nt_regs_pkg::IRQ_MM_VERIFY] = 1'b0;

  // cycle 13: decision
  nt_fwd_decide #(
      .NUM_PORTS(NUM_PORTS)
  ) u_decide (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .in_valid    (s13_valid),
      .in_rec      (s13_rec),
      .out_valid   (s14_valid),
      .out_decision(s14)
  );

  // cycle 14: admission request, answered in cycle 16
  assign admit.req_valid = s14_valid && s14.dest != '0;
  assign admit.req_dest  = s14.dest;
  assign admit.req_class = s14.tclass;
  assign admit.req_cells = s14.desc.frame.cells;
  assign admit.req_first_bank = s14.desc.frame.first_bank;

  nt_pipe_delay #(
      .WIDTH(DECISION_W),
      .DEPTH(2)
  ) u_admit_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s14_valid),
      .in_data  (s14),
      .out_valid(s16_valid),
      .out_data (s16)
  );

  // cycle 16: verdict and enqueue
  assign admitted = admit.rsp_valid ? (admit.rsp_admit & s16.dest) : '0;
  assign admission_refused = s16.dest != '0 && admitted != s16.dest;

  always_comb begin
    logic [3:0] copies;
    copies = '0;
    for (int port = 0; port < MAX_DEST; port++) begin
      copies = copies + 4'(admitted[port]);
    end

    verdict.valid = s16_valid;
    verdict.result.channel = s16.channel;
    verdict.result.enqueue = admitted != '0;
    verdict.result.copies = copies;
    if (s16.reason != DROP_NONE) begin
      verdict.result.reason = s16.reason;
    end else if (admitted == '0) begin
      verdict.result.reason = DROP_ADMISSION;
    end else begin
      verdict.result.reason = DROP_NONE;
    end

    enq.valid = s16_valid && admitted != '0;
    enq.dest = admitted;
    enq.tclass = s16.tclass;
    enq.desc = s16.desc;
    enq.desc.copies = copies;
  end

  // counters at the ingress port, one pulse a frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_ev <= '0;
    end else begin
      cnt_ev <= '0;
      for (int port = 0; port < MAX_DEST; port++) begin
        if (s16_valid && s16.port == PORT_W'(port)) begin
          cnt_ev[port].inc[CNT_DROP_VLAN] <= s16.count_vlan;
          cnt_ev[port].inc[CNT_DROP_NO_BUFFER] <= s16.count_nobuf;
          cnt_ev[port].inc[CNT_DROP_NO_DEST] <= s16.count_no_dest;
          cnt_ev[port].inc[CNT_HOST_TRAP] <= s16.count_trap;
          cnt_ev[port].inc[CNT_DROP_ADMISSION] <= admission_refused;
          cnt_ev[port].inc[CNT_DROP_FILTER] <= s16.reason == DROP_FILTER;
          cnt_ev[port].inc[CNT_DROP_GATE] <= s16.reason == DROP_GATE;
          cnt_ev[port].inc[CNT_DROP_METER] <= s16.reason == DROP_METER;
          cnt_ev[port].inc[CNT_DROP_FRER] <= s16.reason == DROP_FRER;
        end
      end
    end
  end

endmodule
