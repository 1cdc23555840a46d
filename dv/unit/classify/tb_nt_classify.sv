module tb_nt_classify #(
    parameter int NUM_PORTS = 8
);

  import nt_pkg::*;
  import classify_ref_pkg::*;

  localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1;
  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int RANDOM_CYCLES = 240000;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int WAIT_BOUND = 32;
  localparam int POOL_SIZE = 48;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  port_cnt_ev_t [MAX_DEST-1:0] cnt_ev;
  logic clear_done;

  nt_time_if time_now ();
  nt_req_if #(.N(NUM_CHANNELS)) req ();
  nt_verdict_if verdict ();
  nt_admit_if admit ();
  nt_enq_if enq ();
  nt_tbl_cmd_if tbl ();

  // register regions of the per-stream units, left idle here
  nt_reg_bus_if stream_bus ();
  assign stream_bus.wr_valid = 1'b0;
  assign stream_bus.wr_addr = '0;
  assign stream_bus.wr_data = '0;
  assign stream_bus.wr_strb = '0;
  assign stream_bus.rd_valid = 1'b0;
  assign stream_bus.rd_addr = '0;
  // the filter region sets the no-match rule of a port
  nt_reg_bus_if filter_bus ();
  initial begin
    filter_bus.wr_valid = 1'b0;
    filter_bus.wr_addr = '0;
    filter_bus.wr_data = '0;
    filter_bus.wr_strb = '0;
    filter_bus.rd_valid = 1'b0;
    filter_bus.rd_addr = '0;
  end
  nt_reg_bus_if meter_bus ();
  assign meter_bus.wr_valid = 1'b0;
  assign meter_bus.wr_addr = '0;
  assign meter_bus.wr_data = '0;
  assign meter_bus.wr_strb = '0;
  assign meter_bus.rd_valid = 1'b0;
  assign meter_bus.rd_addr = '0;
  nt_reg_bus_if frer_bus ();
  assign frer_bus.wr_valid = 1'b0;
  assign frer_bus.wr_addr = '0;
  assign frer_bus.wr_data = '0;
  assign frer_bus.wr_strb = '0;
  assign frer_bus.rd_valid = 1'b0;
  assign frer_bus.rd_addr = '0;
  logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] irq_event;
  family_ev_t [FAMILY_NUM-1:0] family_ev;
  family_ev_t individual_ev;

  nt_classify #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .time_in               (time_now.sink),
      .req                   (req.sink),
      .verdict               (verdict.source),
      .admit                 (admit.client),
      .enq                   (enq.source),
      .tbl                   (tbl.server),
      .stream_bus            (stream_bus.device),
      .filter_bus            (filter_bus.device),
      .meter_bus             (meter_bus.device),
      .frer_bus              (frer_bus.device),
      .irq_event             (irq_event),
      .family_ev             (family_ev),
      .recovery_individual_ev(individual_ev),
      .cnt_ev                (cnt_ev),
      .clear_done            (clear_done)
  );

  nt_classify_bind binds ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  int unsigned cycle;
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  classify_ref model;
  int unsigned errors;

  // channel queues, as the ingress keeps them
  ingress_req_t chan_q[NUM_CHANNELS][$];
  ingress_req_t inject_q[NUM_CHANNELS][$];
  int unsigned next_request[NUM_CHANNELS];
  bit [7:0] count8;

  // stimulus knobs
  int traffic_percent;
  bit traffic_on;
  bit host_on;
  bit preempt_on;
  mac_addr_t pool[POOL_SIZE];
  int error_percent;
  bit model_exact;
  bit burst_mode;
  int unsigned burst_next;

  // expected verdicts
  typedef struct {
    int unsigned  due;
    expect_t      exp;
    ingress_req_t req;
  } pending_t;
  pending_t pending[$];

  // admission responder
  port_mask_t admit_pipe_dest[1];
  bit admit_pipe_valid[1];
  int refuse_percent;

  // table commands
  typedef struct {
    tbl_id_e tbl;
    tbl_op_e op;
    logic [15:0] index;
    logic [TBL_DATA_WORDS-1:0][31:0] data;
  } command_t;
  command_t cmd_q[$];
  rsp_t rsp_q[$];
  rsp_t last_rsp;
  int unsigned rsp_count;
  bit flush_active;
  bit [10:0] flush_set;
  bit flush_filter;
  bit [3:0] flush_port;
  int unsigned cmd_wait_cycles;
  int unsigned max_cmd_wait;

  // counters
  int unsigned cnt_seen[MAX_DEST][PORT_CNT_NUM];
  int unsigned cnt_exp[MAX_DEST][PORT_CNT_NUM];

  // coverage of the reference
  int unsigned picks;
  int unsigned aged_picks;
  int unsigned max_wait;
  int unsigned verdicts;
  int unsigned enqueues;
  int unsigned reasons[16];

  function automatic mac_addr_t random_mac();
    return 48'({$urandom(), $urandom()}) & 48'hFEFF_FFFF_FFFF;
  endfunction

  // half the pool falls in three sets of VID 1, so sets fill and writes meet
  function automatic void make_pool();
    for (int i = 0; i < POOL_SIZE; i++) begin
      mac_addr_t mac = random_mac();
      if (i % 2 == 0) begin
        mac[10:0] = 0;
        mac[10:0] = set_of(12'd1, mac) ^ 11'(5 + i % 3);
      end
      pool[i] = mac;
    end
  endfunction

  function automatic ingress_req_t make_request(int channel, bit [7:0] arrival);
    ingress_req_t r;
    int pick_kind;
    r = '0;
    r.channel = CHANNEL_W'(channel);
    r.port = (channel == HOST_CHANNEL) ? PORT_W'(HOST_PORT) : PORT_W'(channel / 2);
    r.preemptable = channel != HOST_CHANNEL && channel % 2 == 1;
    r.arrival = arrival;
    r.status.err = ($urandom_range(99) < error_percent) ? RX_FCS : RX_OK;
    r.status.length = LEN_W'($urandom_range(1996, 60));
    r.frame.cells = FRAME_CELLS_W'((int'(r.status.length) + 31) / 32);
    r.frame.first_cell[0] = cell_t'($urandom());
    r.frame.first_bank = 2'($urandom());
    r.frame.nobuf = $urandom_range(99) < error_percent;
    r.ts = {16'h0, $urandom(), $urandom()};
    r.parse.sa = pool[$urandom_range(POOL_SIZE-1)];
    if ($urandom_range(99) < 3) r.parse.sa[40] = 1'b1;
    pick_kind = $urandom_range(99);
    if (pick_kind < 60) r.parse.da = pool[$urandom_range(POOL_SIZE-1)];
    else if (pick_kind < 70) r.parse.da = 48'hFFFF_FFFF_FFFF;
    else if (pick_kind < 75) r.parse.da = 48'h0180_C200_0000 | 48'($urandom_range(15));
    else if (pick_kind < 85) r.parse.da = 48'h0100_5E00_0000 | 48'($urandom_range(3));
    else r.parse.da = random_mac();
    pick_kind = $urandom_range(99);
    if (pick_kind < 40) begin
      r.parse.ctag = 1'b1;
      r.parse.vid  = vid_t'($urandom_range(3));
      r.parse.pcp  = 3'($urandom());
      r.parse.dei  = 1'($urandom());
    end else if (pick_kind < 45) begin
      r.parse.stag = 1'b1;
      r.parse.ctag = 1'($urandom());
      r.parse.vid  = vid_t'($urandom_range(3));
    end
    r.parse.ptp = $urandom_range(99) < 8;
    r.parse.ptp_msg_type = 4'($urandom());
    r.parse.ptp_udp = r.parse.ptp && 1'($urandom());
    r.parse.ipv6 = 1'($urandom());
    r.parse.ptp_two_step = $urandom_range(99) < 10;
    r.parse.l4_dport = $urandom_range(99) < 80 ? 16'd319 : 16'd320;
    // PTP octet 0 often near the end of the frame, so the correction field is cut at times
    if ($urandom_range(99) < 60) begin
      r.parse.ptp_offset = r.status.length - LEN_W'($urandom_range(24, 0));
    end else begin
      r.parse.ptp_offset = LEN_W'($urandom());
    end
    if (channel == HOST_CHANNEL && $urandom_range(99) < 40) begin
      r.host.directed = port_mask_t'($urandom());
      r.host.class_valid = 1'($urandom());
      r.host.tclass = 3'($urandom());
      r.host.ts_request = 1'($urandom());
      r.host.ts_tag = 8'($urandom());
    end
    return r;
  endfunction

  // the pick that the rules give
  function automatic int expected_pick();
    int best;
    int best_rank;
    int best_age;
    best = -1;
    best_rank = -1;
    best_age = -1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (chan_q[c].size() != 0) begin
        int age = int'(8'(count8 - chan_q[c][0].arrival));
        int rank = (age >= ARB_AGE_LIMIT) ? 2 : (c < HOST_CHANNEL && c % 2 == 0) ? 1 : 0;
        if (rank > best_rank || (rank == best_rank && age > best_age)) begin
          best = c;
          best_rank = rank;
          best_age = age;
        end
      end
    end
    return best;
  endfunction

  // a one-step event message whose frame holds the whole correction field
  function automatic bit ptp_event(parse_t parse, logic [LEN_W-1:0] length);
    return parse.ptp && parse.ptp_msg_type < 4 && !parse.ptp_two_step
        && (!parse.ptp_udp || parse.l4_dport == 16'd319)
        && int'(parse.ptp_offset) + 16 <= int'(length);
  endfunction

  int seen_ptp_cut = 0;
  int seen_ptp_whole = 0;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic check_verdict(pending_t p, port_mask_t admitted);
    expect_t e = p.exp;
    int copies = $countones(admitted);
    drop_e reason = e.reason;
    if (e.enqueue_possible && admitted == 0) reason = DROP_ADMISSION;
    verdicts++;
    reasons[reason]++;
    if (verdict.result.channel != CHANNEL_W'(e.channel) ||
        verdict.result.enqueue != (copies != 0) || verdict.result.copies != 4'(copies) ||
        verdict.result.reason != reason) begin
      fail($sformatf(
           "verdict ch %0d enq %0d copies %0d reason %0d, expected ch %0d copies %0d reason %0d (dest %h)",
           verdict.result.channel,
           verdict.result.enqueue,
           verdict.result.copies,
           verdict.result.reason,
           e.channel,
           copies,
           reason,
           e.dest
           ));
    end
    if (enq.valid != (copies != 0)) fail("enqueue valid differs from the verdict");
    if (copies != 0) begin
      enqueues++;
      if (enq.dest != admitted) fail($sformatf("enqueue dest %h, expected %h", enq.dest, admitted));
      for (int q = 0; q < MAX_DEST; q++) begin
        if (admitted[q] && enq.tclass[q] != e.tclass[q])
          fail($sformatf("class at port %0d is %0d, expected %0d", q, enq.tclass[q], e.tclass[q]));
      end
      if (enq.desc.frame != p.req.frame || enq.desc.length != p.req.status.length ||
          enq.desc.src_port != p.req.port || enq.desc.ts != p.req.ts)
        fail("descriptor frame, length, port or timestamp differs");
      if (enq.desc.edit.vid != e.vid || enq.desc.edit.pcp != e.pcp ||
          enq.desc.edit.dei != e.dei || enq.desc.edit.tagged_in != e.tagged_in ||
          enq.desc.edit.untagged != e.untagged || enq.desc.edit.no_edit != e.no_edit ||
          enq.desc.edit.host_reason != e.host_reason ||
          enq.desc.edit.ts_request != p.req.host.ts_request ||
          enq.desc.edit.ts_tag != p.req.host.ts_tag)
        fail($sformatf(
             "edit fields differ: vid %0d/%0d pcp %0d/%0d reason %0d/%0d",
             enq.desc.edit.vid,
             e.vid,
             enq.desc.edit.pcp,
             e.pcp,
             enq.desc.edit.host_reason,
             e.host_reason
             ));
      if (enq.desc.edit.ptp_event != ptp_event(p.req.parse, p.req.status.length) ||
          enq.desc.edit.ptp_udp != p.req.parse.ptp_udp ||
          enq.desc.edit.ptp_ipv6 != (p.req.parse.ptp_udp && p.req.parse.ipv6) ||
          enq.desc.edit.ptp_offset != p.req.parse.ptp_offset ||
          enq.desc.edit.ptp_trailer != p.req.parse.ptp_trailer)
        fail($sformatf("PTP edit fields differ: event %0b/%0b offset %0d length %0d",
                       enq.desc.edit.ptp_event, ptp_event(p.req.parse, p.req.status.length),
                       p.req.parse.ptp_offset, p.req.status.length));
      if (p.req.parse.ptp && p.req.parse.ptp_msg_type < 4 && !p.req.parse.ptp_two_step) begin
        if (int'(p.req.parse.ptp_offset) + 16 > int'(p.req.status.length)) seen_ptp_cut++;
        else seen_ptp_whole++;
      end
    end
    if (e.count_vlan) cnt_exp[p.req.port][CNT_DROP_VLAN]++;
    if (e.count_nobuf) cnt_exp[p.req.port][CNT_DROP_NO_BUFFER]++;
    if (e.count_no_dest) cnt_exp[p.req.port][CNT_DROP_NO_DEST]++;
    if (e.count_trap) cnt_exp[p.req.port][CNT_HOST_TRAP]++;
    if (e.count_filter) cnt_exp[p.req.port][CNT_DROP_FILTER]++;
    if (e.enqueue_possible && admitted != e.dest) cnt_exp[p.req.port][CNT_DROP_ADMISSION]++;
  endtask

  // one process samples the cycle that ends at this edge and drives the next one
  always @(posedge clk) begin
    if (!rst_n) begin
      count8 <= 8'd0;
      req.valid <= '0;
      req.req <= '0;
      tbl.req_valid <= 1'b0;
      admit.rsp_valid <= 1'b0;
      admit.rsp_admit <= '0;
      admit_pipe_valid <= '{0};
    end else begin
      int   exp_pick;
      bit   accepted;
      rsp_t r;

      // arbitration
      exp_pick = expected_pick();
      if (exp_pick < 0) begin
        if (req.ready != 0) fail("pick without a request");
      end else if (req.ready != NUM_CHANNELS'(1 << exp_pick)) begin
        fail($sformatf("picked %b, expected channel %0d", req.ready, exp_pick));
      end
      accepted = tbl.req_valid && tbl.req_ready;

      // the slot, in the reference
      if (exp_pick >= 0 && req.ready[exp_pick]) begin
        pending_t p;
        automatic int unsigned waited = 32'(8'(count8 - chan_q[exp_pick][0].arrival));
        picks++;
        if (waited >= ARB_AGE_LIMIT) aged_picks++;
        if (waited > max_wait) max_wait = waited;
        p.req = chan_q[exp_pick].pop_front();
        p.due = cycle + PIPE_LATENCY;
        p.exp = model.frame(p.req, cfg);
        pending.push_back(p);
      end else if (accepted) begin
        automatic command_t c = cmd_q.pop_front();
        rsp_q.push_back(model.command(c.tbl, c.op, c.index, c.data));
        if (c.tbl == TBL_FDB && c.op == TBL_OP_FLUSH && rsp_q[$].status == TBL_OK) begin
          flush_active = 1;
          flush_filter = c.data[2][31];
          flush_port   = c.index[3:0];
          model.flush_step(0, flush_filter, flush_port);
          flush_set = 1;
        end
        cmd_wait_cycles = 0;
      end else if (flush_active) begin
        model.flush_step(flush_set, flush_filter, flush_port);
        if (flush_set == 11'h7FF) flush_active = 0;
        flush_set++;
      end
      model.end_slot();

      // verdicts
      if (verdict.valid) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          fail("verdict without a pick 16 cycles before");
        end else begin
          if (model_exact)
            check_verdict(pending.pop_front(), admit.rsp_valid ? admit.rsp_admit : '0);
          else void'(pending.pop_front());
        end
      end else if (pending.size() != 0 && pending[0].due == cycle) begin
        fail("no verdict 16 cycles after the pick");
        void'(pending.pop_front());
      end

      // table answers
      if (tbl.rsp_valid) begin
        rsp_count++;
        if (rsp_q.size() == 0) begin
          fail("table answer without a command");
        end else begin
          r = rsp_q.pop_front();
          last_rsp = '{status: tbl.rsp_status, index: tbl.rsp_index, data: tbl.rsp_data};
          if (model_exact &&
              (tbl.rsp_status != r.status || tbl.rsp_index != r.index || tbl.rsp_data != r.data))
            fail($sformatf(
                 "table answer %0d %h %h, expected %0d %h %h",
                 tbl.rsp_status,
                 tbl.rsp_index,
                 tbl.rsp_data[2:0],
                 r.status,
                 r.index,
                 r.data[2:0]
                 ));
        end
      end
      if (tbl.req_valid && !accepted) cmd_wait_cycles++;
      if (cmd_wait_cycles > max_cmd_wait) max_cmd_wait = cmd_wait_cycles;

      // counter pulses
      for (int q = 0; q < MAX_DEST; q++) begin
        for (int n = 0; n < PORT_CNT_NUM; n++) begin
          if (cnt_ev[q].inc[n]) cnt_seen[q][n]++;
        end
      end

      // admission responder
      admit.rsp_valid <= admit_pipe_valid[0];
      admit.rsp_admit <= admit_pipe_dest[0];
      admit_pipe_valid[0] <= admit.req_valid;
      admit_pipe_dest[0] <= admit.req_dest & (($urandom_range(
          99
      ) < refuse_percent) ? port_mask_t'($urandom()) : '1);

      // next cycle
      cycle++;
      count8 <= count8 + 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        automatic
        bit
        allowed = traffic_on && (c == HOST_CHANNEL ? host_on : (c % 2 == 0 || preempt_on));
        if (burst_mode && cycle >= burst_next) begin
          if (chan_q[c].size() < 2) chan_q[c].push_back(make_request(c, count8 + 1'b1));
          // with nine channels, two requests each still keep within 17 beyond the line rate
          if (2 * NUM_CHANNELS <= 18 && chan_q[c].size() < 2)
            chan_q[c].push_back(make_request(c, count8 + 1'b1));
          if (c == NUM_CHANNELS - 1) burst_next = cycle + 18 + $urandom_range(6);
        end else if (inject_q[c].size() != 0 && chan_q[c].size() < 2) begin
          automatic ingress_req_t nr = inject_q[c].pop_front();
          nr.arrival = count8 + 1'b1;
          chan_q[c].push_back(nr);
        end else if (allowed && cycle >= next_request[c / 2 * 2] && chan_q[c].size() < 2 &&
                     (c == HOST_CHANNEL || c % 2 == 0 || $urandom_range(
                1
            ) == 0)) begin
          // a port's two channels share its line: one 64-byte frame every 10.5 cycles at most
          chan_q[c].push_back(make_request(c, count8 + 1'b1));
          next_request[c / 2 * 2] = cycle + ((c == HOST_CHANNEL) ? 10 : 10 + cycle % 2) +
              ((100 - traffic_percent) * $urandom_range(40) / 100);
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        req.valid[c] <= chan_q[c].size() != 0;
        req.req[c]   <= (chan_q[c].size() != 0) ? chan_q[c][0] : '0;
      end
      if (cmd_q.size() != 0) begin
        tbl.req_valid <= 1'b1;
        tbl.req_table <= cmd_q[0].tbl;
        tbl.req_op <= cmd_q[0].op;
        tbl.req_index <= cmd_q[0].index;
        tbl.req_data <= cmd_q[0].data;
      end else begin
        tbl.req_valid <= 1'b0;
      end
    end
  end

  // command helpers
  function automatic command_t fdb_cmd(tbl_op_e op, mac_addr_t mac, vid_t vid,
                                       port_mask_t mask = '0, bit fixed = 0, bit hit = 0);
    command_t c;
    c.tbl = TBL_FDB;
    c.op = op;
    c.index = '0;
    c.data = '0;
    c.data[0] = mac[31:0];
    c.data[1] = {4'b0, vid, mac[47:32]};
    c.data[2] = {13'b0, hit, 1'b0, fixed, 7'b0, mask};
    return c;
  endfunction

  function automatic command_t vlan_cmd(tbl_op_e op, int vid, port_mask_t member = '0,
                                        port_mask_t untag = '0);
    command_t c;
    c.tbl = TBL_VLAN;
    c.op = op;
    c.index = 16'(vid);
    c.data = '0;
    c.data[0] = {7'b0, untag, 7'b0, member};
    return c;
  endfunction

  task automatic push_cmd(command_t c);
    cmd_q.push_back(c);
  endtask

  task automatic wait_commands();
    while (cmd_q.size() != 0 || rsp_q.size() != 0) @(posedge clk);
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 40) begin
      bit busy = pending.size() != 0 || cmd_q.size() != 0 || rsp_q.size() != 0 || flush_active;
      @(posedge clk);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (chan_q[c].size() != 0 || inject_q[c].size() != 0) busy = 1;
      end
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  task automatic random_config();
    for (int p = 0; p < MAX_DEST; p++) begin
      cfg.port[p].learn_enable = $urandom_range(9) != 0;
      cfg.port[p].ingress_filter = $urandom_range(3) == 0;
      cfg.port[p].accept_types = ($urandom_range(4) == 0) ? 2'($urandom_range(2)) : ACCEPT_ALL;
      cfg.port[p].pvid = vid_t'($urandom_range(3) == 0 ? 2 : 1);
      cfg.port[p].default_pcp = 3'($urandom());
      cfg.port[p].trap_ptp = 1'($urandom());
      cfg.port[p].trap_link_local = $urandom_range(3) != 0;
      for (int k = 0; k < 8; k++) cfg.port[p].pcp_to_class[k] = 3'($urandom());
    end
  endtask

  task automatic random_command();
    int kind = $urandom_range(99);
    mac_addr_t mac = pool[$urandom_range(POOL_SIZE-1)];
    vid_t vid = vid_t'($urandom_range(2) + 1);
    command_t c;
    if (kind < 30) c = fdb_cmd(TBL_OP_LOOKUP, mac, vid);
    else if (kind < 45)
      c = fdb_cmd(TBL_OP_ADD, mac, vid, port_mask_t'($urandom()), 1'($urandom()), 1'($urandom()));
    else if (kind < 60) c = fdb_cmd(TBL_OP_DELETE, mac, vid);
    else if (kind < 72) begin
      c = fdb_cmd(TBL_OP_READ, mac, vid);
      c.index = 16'({set_of(vid, mac), 2'($urandom())});
    end else if (kind < 80) c = vlan_cmd(TBL_OP_READ, $urandom_range(3));
    else if (kind < 86)
      c = vlan_cmd(
          TBL_OP_WRITE, 2 + $urandom_range(1), port_mask_t'($urandom()), port_mask_t'($urandom())
      );
    else if (kind < 90) begin
      c = fdb_cmd(TBL_OP_FLUSH, 0, 0);
      c.data[2][31] = 1'($urandom());
      c.index = 16'($urandom_range(8));
    end else if (kind < 95) begin
      c = fdb_cmd(TBL_OP_READ, 0, 0);
      c.index = 16'($urandom_range(9000));
    end else begin
      c = fdb_cmd(TBL_OP_ADD, mac, vid);
      c.tbl = tbl_id_e'(2 + $urandom_range(13));
    end
    push_cmd(c);
  endtask

  // FILTER_PORT[port].NO_MATCH_DROP of the stream filter region
  task automatic filter_no_match(int port, logic drop);
    @(posedge clk);
    filter_bus.wr_valid <= 1'b1;
    filter_bus.wr_addr <= 12'(4 * port);
    filter_bus.wr_data <= 32'(drop);
    filter_bus.wr_strb <= 4'hF;
    @(posedge clk);
    filter_bus.wr_valid <= 1'b0;
    @(posedge clk);
    model.no_match_drop[port] = drop;
  endtask

  task automatic expect_rsp(tbl_status_e status, string what);
    wait_commands();
    if (last_rsp.status != status)
      fail($sformatf("%s: status %0d, expected %0d", what, last_rsp.status, status));
  endtask

  initial begin
    model = new(NUM_PORTS);
    make_pool();
    cfg = '0;
    for (int p = 0; p < MAX_DEST; p++) begin
      cfg.port[p].rx_enable = 1'b1;
      cfg.port[p].tx_enable = 1'b1;
      cfg.port[p].learn_enable = 1'b1;
      cfg.port[p].trap_link_local = 1'b1;
      cfg.port[p].pvid = vid_t'(1);
      for (int k = 0; k < 8; k++) cfg.port[p].pcp_to_class[k] = 3'(k);
    end
    cfg.fdb_learn_enable = 1'b1;
    cfg.aging_enable = 1'b0;
    cfg.aging_period = 32'h1B48EB58;
    time_now.now = '0;
    time_now.jump = 1'b0;
    model_exact = 1;
    traffic_on = 0;
    host_on = 1;
    preempt_on = 0;
    traffic_percent = 100;
    error_percent = 0;
    refuse_percent = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // initialization
    while (!clear_done) @(posedge clk);
    $display("cleared after %0d cycles", cycle);
    if (cycle > 528) fail("clear took longer than the initialization budget");

    // VLANs 2 and 3
    push_cmd(vlan_cmd(TBL_OP_WRITE, 2, 9'h0FF, 9'h00F));
    push_cmd(vlan_cmd(TBL_OP_WRITE, 3, 9'h155, 9'h000));
    push_cmd(vlan_cmd(TBL_OP_READ, 1));
    expect_rsp(TBL_OK, "VLAN read");
    if (last_rsp.data[0] != {7'b0, 9'((1 << NUM_PORTS) - 1), 7'b0, 9'((1 << NUM_PORTS) - 1)})
      fail("VID 1 not all network ports after reset");

    // an operation the MAC table does not take
    push_cmd(fdb_cmd(TBL_OP_WRITE, pool[0], vid_t'(1)));
    expect_rsp(TBL_BAD_ARG, "MAC table write");

    // one new source on two ports in one cycle makes one entry
    begin
      automatic mac_addr_t mac = random_mac();
      ingress_req_t a;
      automatic int found = 0;
      a = make_request(0, 0);
      a.status.err = RX_OK;
      a.frame.nobuf = 0;
      a.parse = '0;
      a.parse.sa = mac;
      a.parse.da = 48'hFFFF_FFFF_FFFF;
      a.channel = 2;
      a.port = 1;
      inject_q[2].push_back(a);
      a.channel = 0;
      a.port = 0;
      inject_q[0].push_back(a);
      wait_idle();
      for (int w = 0; w < 4; w++) begin
        automatic command_t c = fdb_cmd(TBL_OP_READ, 0, 0);
        c.index = 16'({set_of(12'd1, mac), 2'(w)});
        push_cmd(c);
        wait_commands();
        if (last_rsp.data[2][17] && last_rsp.data[0] == mac[31:0]) begin
          found++;
          if (last_rsp.data[2][8:0] != 9'h001) fail("first picked port did not keep the entry");
        end
      end
      if (found != 1) fail($sformatf("back-to-back new source made %0d entries", found));
      if (model.skips == 0) fail("second learn was not skipped");
    end

    // discarded frames never learn
    begin
      automatic mac_addr_t mac = random_mac();
      ingress_req_t a;
      cfg.port[2].ingress_filter = 1'b1;
      for (int k = 0; k < 3; k++) begin
        a = make_request(2 * k, 0);
        a.parse = '0;
        a.parse.sa = mac;
        a.parse.da = 48'hFFFF_FFFF_FFFF;
        a.status.err = (k == 0) ? RX_FCS : RX_OK;
        a.frame.nobuf = k == 1;
        if (k == 2) begin
          a.parse.ctag = 1;
          a.parse.vid  = 12'd4;
        end
        inject_q[2*k].push_back(a);
      end
      wait_idle();
      push_cmd(fdb_cmd(TBL_OP_LOOKUP, mac, 12'd1));
      expect_rsp(TBL_NOT_FOUND, "receive error or no-buffer frame learned");
      push_cmd(fdb_cmd(TBL_OP_LOOKUP, mac, 12'd4));
      expect_rsp(TBL_NOT_FOUND, "VLAN-dropped frame learned");

      // a multicast source is never learned
      a = make_request(6, 0);
      a.status.err = RX_OK;
      a.frame.nobuf = 0;
      a.parse = '0;
      a.parse.sa = mac | 48'h0100_0000_0000;
      a.parse.da = 48'hFFFF_FFFF_FFFF;
      inject_q[6].push_back(a);
      wait_idle();
      push_cmd(fdb_cmd(TBL_OP_LOOKUP, mac | 48'h0100_0000_0000, 12'd1));
      expect_rsp(TBL_NOT_FOUND, "multicast source learned");
      cfg.port[2].ingress_filter = 1'b0;

      // a frame dropped by the stream filter learns nothing
      filter_no_match(1, 1'b1);
      a = make_request(2, 0);
      a.status.err = RX_OK;
      a.frame.nobuf = 0;
      a.parse = '0;
      a.parse.sa = mac ^ 48'h0000_0000_0F00;
      a.parse.da = 48'hFFFF_FFFF_FFFF;
      inject_q[2].push_back(a);
      wait_idle();
      filter_no_match(1, 1'b0);
      push_cmd(fdb_cmd(TBL_OP_LOOKUP, mac ^ 48'h0000_0000_0F00, 12'd1));
      expect_rsp(TBL_NOT_FOUND, "frame dropped by the stream filter learned");
    end

    // static and multicast entries
    push_cmd(fdb_cmd(TBL_OP_ADD, 48'h0100_5E00_0001, 12'd1, 9'h10A, 1, 0));
    push_cmd(fdb_cmd(TBL_OP_ADD, 48'h0100_5E00_0002, 12'd1, 9'h0F0, 1, 0));
    push_cmd(fdb_cmd(TBL_OP_ADD, pool[1], 12'd1, 9'h004, 1, 0));
    push_cmd(fdb_cmd(TBL_OP_ADD, pool[3], 12'd1, 9'h100, 1, 0));
    wait_commands();

    // a frame sets the hit flag of its own dynamic entry
    begin
      automatic ingress_req_t a = make_request(0, 0);
      push_cmd(fdb_cmd(TBL_OP_ADD, pool[5], 12'd1, 9'h001, 0, 0));
      wait_commands();
      // clear of the nine-slot learn window behind the add
      repeat (12) @(posedge clk);
      a.status.err = RX_OK;
      a.frame.nobuf = 0;
      a.parse = '0;
      a.parse.sa = pool[5];
      a.parse.da = 48'hFFFF_FFFF_FFFF;
      inject_q[0].push_back(a);
      wait_idle();
      push_cmd(fdb_cmd(TBL_OP_LOOKUP, pool[5], 12'd1));
      expect_rsp(TBL_OK, "dynamic entry lookup");
      if (!last_rsp.data[2][18]) fail("frame did not set the hit flag");
    end

    // delete issued while a flush runs waits for it
    begin
      automatic command_t c = fdb_cmd(TBL_OP_FLUSH, 0, 0);
      int unsigned start;
      push_cmd(c);
      push_cmd(fdb_cmd(TBL_OP_DELETE, pool[1], 12'd1));
      start = cycle;
      wait_commands();
      if (last_rsp.status != TBL_OK) fail("delete of a static entry after the flush failed");
      if (cycle - start < 2048) fail("delete did not wait for the flush");
      push_cmd(fdb_cmd(TBL_OP_ADD, pool[1], 12'd1, 9'h004, 1, 0));
      wait_commands();
    end

    // a preemptable request reaches the age limit behind a stream of express requests
    begin
      automatic ingress_req_t a = make_request(1, 0);
      inject_q[1].push_back(a);
      for (int k = 0; k < 24 / NUM_PORTS; k++) begin
        for (int c = 0; c < HOST_CHANNEL; c += 2) inject_q[c].push_back(make_request(c, 0));
      end
      wait_idle();
      if (aged_picks == 0) fail("no request reached the age limit");
    end

    // random traffic, configuration and commands at full load
    for (int phase = 0; phase < 6; phase++) begin
      wait_idle();
      random_config();
      traffic_percent = (phase % 2 == 0) ? 100 : 60;
      preempt_on = phase >= 2;
      error_percent = 4;
      refuse_percent = (phase >= 3) ? 20 : 0;
      traffic_on = 1;
      repeat (RANDOM_CYCLES / 6) begin
        @(posedge clk);
        if (cmd_q.size() == 0 && $urandom_range(99) < 2) random_command();
      end
      traffic_on = 0;
    end
    wait_idle();

    // every channel at once, so requests reach the age limit
    random_config();
    error_percent = 4;
    refuse_percent = 10;
    burst_mode = 1;
    repeat (RANDOM_CYCLES / 6) begin
      @(posedge clk);
      if (cmd_q.size() == 0 && $urandom_range(99) < 2) random_command();
    end
    burst_mode = 0;
    wait_idle();

    // aging with a short period
    begin
      automatic mac_addr_t mac = random_mac();
      ingress_req_t a;
      int unsigned learned_at;
      int unsigned gone_at;
      random_config();
      for (int p = 0; p < MAX_DEST; p++) begin
        cfg.port[p].learn_enable = 1;
        cfg.port[p].accept_types = ACCEPT_ALL;
        cfg.port[p].ingress_filter = 0;
        cfg.port[p].pvid = 1;
      end
      // the reference does not follow aging slots, so only the entry's lifetime is checked here
      model_exact = 0;
      refuse_percent = 0;
      cfg.aging_period = 32'd16;
      cfg.aging_enable = 1'b1;
      repeat (3000) @(posedge clk);
      a = make_request(4, 0);
      a.status.err = RX_OK;
      a.frame.nobuf = 0;
      a.parse = '0;
      a.parse.sa = mac;
      a.parse.da = 48'hFFFF_FFFF_FFFF;
      inject_q[4].push_back(a);
      learned_at = cycle;
      // the learn is written in cycle 11 of the frame's slot
      wait_idle();
      gone_at = 0;
      while (gone_at == 0 && cycle < learned_at + 3 * 16 * 256) begin
        push_cmd(fdb_cmd(TBL_OP_LOOKUP, mac, 12'd1));
        wait_commands();
        if (last_rsp.status == TBL_NOT_FOUND) gone_at = cycle;
        repeat (50) @(posedge clk);
      end
      if (gone_at == 0) begin
        fail("entry was not aged within three periods");
      end else begin
        $display("aged entry removed %0d cycles after it was learned", gone_at - learned_at);
        if (gone_at - learned_at < 16 * 256 || gone_at - learned_at > 2 * 16 * 256 + 2100)
          fail($sformatf(
               "entry aged after %0d cycles, expected one to two periods", gone_at - learned_at));
      end
      cfg.aging_enable = 1'b0;
    end

    wait_idle();
    repeat (5) @(posedge clk);
    for (int q = 0; q < MAX_DEST; q++) begin
      for (int n = 0; n < PORT_CNT_NUM; n++) begin
        if (cnt_seen[q][n] != cnt_exp[q][n])
          fail($sformatf(
               "port %0d counter %0d: %0d pulses, expected %0d", q, n, cnt_seen[q][n], cnt_exp[q][n]
               ));
      end
    end

    $display("picks %0d (aged %0d), longest wait %0d, verdicts %0d, enqueues %0d", picks,
             aged_picks, max_wait, verdicts, enqueues);
    $display("learns %0d, skipped learns %0d, moves %0d, table answers %0d", model.learns,
             model.skips, model.moves, rsp_count);
    $display("drops: rx %0d nobuf %0d vlan %0d no-dest %0d admission %0d", reasons[DROP_RX_ERROR],
             reasons[DROP_NO_BUFFER], reasons[DROP_VLAN], reasons[DROP_NO_DEST],
             reasons[DROP_ADMISSION]);
    $display("one-step PTP enqueued: correction field whole %0d, cut %0d", seen_ptp_whole,
             seen_ptp_cut);
    if (max_wait > WAIT_BOUND) fail("a request waited over the bound");
    if (seen_ptp_cut == 0 || seen_ptp_whole == 0) fail("a PTP case was never reached");
    if (aged_picks == 0 || model.moves == 0 || reasons[DROP_VLAN] == 0 ||
        reasons[DROP_ADMISSION] == 0)
      fail("a case was never reached");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
