module tb_nt_frer #(
    parameter int FRER_HISTORY = 32
);

  import nt_pkg::*;
  import nt_classify_pkg::*;
  import frer_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int CLEAR_BOUND = 528;
  localparam int TICK = 64;
  localparam int DEPTH = 16;
  localparam int RANDOM_FRAMES = 20000;
  // a scan under the heaviest frame load of a build of eight ports, from the interface reference
  localparam int SCAN_BOUND = 10554;
  localparam int LOAD_CYCLES = 32000;
  localparam int RESET_TICKS = 2;
  localparam int FIRST_TIMED = 400;
  localparam int TIMED = 64;
  // the last timed frame's slot, its tick in cycle 11, the period and the tick it ends in,
  // then one scan and the 14 cycles from a visit's slot to its counter update
  localparam int EARLIEST_RESET = (RESET_TICKS - 1) * TICK;
  localparam int LATEST_RESET = TIMED + TIMED / 9 + 11 + (RESET_TICKS + 1) * TICK + SCAN_BOUND + 14;

  typedef struct {
    bit         frame;
    bit         cmd;
    ref_frame_t fr;
    maint_op_t  op;
    bit         expect_discard;
    int         expect_seq;
    tbl_status_e expect_status;
    bit [2:0][31:0] expect_words;
    bit         check_state;
    bit [31:0]  expect_state;
    bit [31:0]  expect_history;
    bit         check_balance;
    int         expect_balance;
  } slot_t;

  logic       clk;
  logic       rst_n;
  maint_op_t  op;
  logic       maint_slot;
  logic       rsp_valid;
  tbl_rsp_t   rsp;
  logic       early_valid;
  pipe_rec_t  early_rec;
  logic       in_valid;
  pipe_rec_t  in_rec;
  logic       out_valid;
  pipe_rec_t  out_rec;
  family_ev_t recovery_ev;
  family_ev_t individual_ev;
  family_ev_t seqgen_ev;
  logic       irq_latent;
  logic       clear_done;

  nt_reg_bus_if frer_bus ();

  nt_frer #(
      .FRER_HISTORY(FRER_HISTORY)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .bus        (frer_bus.device),
      .op         (op),
      .maint_slot (maint_slot),
      .rsp_valid  (rsp_valid),
      .rsp        (rsp),
      .early_valid(early_valid),
      .early_rec  (early_rec),
      .in_valid   (in_valid),
      .in_rec     (in_rec),
      .out_valid  (out_valid),
      .out_rec    (out_rec),
      .recovery_ev(recovery_ev),
      .individual_ev(individual_ev),
      .seqgen_ev  (seqgen_ev),
      .irq_latent (irq_latent),
      .clear_done (clear_done)
  );

  nt_frer_bind binds ();
  nt_reg_bus_bind reg_bus_binds ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint cycle;
  int unsigned errors;
  frer_ref model;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // slots go in at cycle 0 in queue order; each one is checked at cycle 13
  slot_t  pending[$];
  slot_t  issued[DEPTH];
  bit     issued_valid[DEPTH];
  int     latent_pulses;
  longint seen_counters[FUNCTIONS][ROW_COUNTERS];
  longint seen_generated[FUNCTIONS];
  longint reset_cycles[FUNCTIONS][$];
  int     in_flight;
  int     checked;

  function automatic slot_t empty_slot();
    slot_t s;
    s.frame = 0;
    s.cmd = 0;
    s.fr = '{default: 0};
    s.op = '0;
    s.expect_discard = 0;
    s.expect_seq = -1;
    s.expect_status = TBL_OK;
    s.expect_words = '0;
    s.check_state = 0;
    s.expect_state = '0;
    s.expect_history = '0;
    s.check_balance = 0;
    s.expect_balance = 0;
    return s;
  endfunction

  function automatic int slot_at(int back);
    return int'((cycle + longint'(4 * DEPTH) - longint'(back)) % longint'(DEPTH));
  endfunction

  function automatic pipe_rec_t record_of(ref_frame_t fr, bit at_decision);
    pipe_rec_t rec;
    rec = '0;
    rec.stream_hit = fr.hit;
    rec.stream.indiv_valid = fr.indiv_valid;
    rec.stream.indiv = FRER_W'(fr.indiv);
    rec.stream.recovery_valid = fr.recovery_valid;
    rec.stream.recovery = FRER_W'(fr.recovery);
    rec.stream.seqgen_valid = fr.seqgen_valid;
    rec.stream.seqgen = FRER_W'(fr.seqgen);
    rec.rtag_in = fr.has_seq;
    rec.rtag_seq = SEQ_NUM_W'(fr.seq);
    rec.discard = at_decision && fr.discarded;
    rec.drop_reason = rec.discard ? DROP_METER : DROP_NONE;
    return rec;
  endfunction

  always @(negedge clk) begin
    slot_t s;
    int at;
    if (!rst_n) begin
      op <= '0;
      maint_slot <= 1'b0;
      early_valid <= 1'b0;
      in_valid <= 1'b0;
      for (int d = 0; d < DEPTH; d++) issued_valid[d] = 0;
    end else begin
      // cycle 13: check the record and the response
      at = slot_at(13);
      if (issued_valid[at] && issued[at].frame) begin
        if (!out_valid) fail("no record in cycle 13");
        else begin
          s = issued[at];
          checked++;
          if (out_rec.discard !== s.expect_discard)
            fail($sformatf("seq %0d: discard %0d, expected %0d", s.fr.seq, out_rec.discard,
                           s.expect_discard));
          if (s.expect_discard && !s.fr.discarded && out_rec.drop_reason != DROP_FRER)
            fail("drop reason is not DROP_FRER");
          if (s.fr.discarded && out_rec.drop_reason != DROP_METER)
            fail("an earlier drop reason was replaced");
          if (s.expect_seq >= 0 && !s.expect_discard && out_rec.seq_num != SEQ_NUM_W'(s.expect_seq))
            fail($sformatf("sequence number %0d, expected %0d", out_rec.seq_num, s.expect_seq));
        end
      end else if (out_valid) begin
        fail("record without a frame");
      end
      if (issued_valid[at] && issued[at].cmd) begin
        s = issued[at];
        if (!rsp_valid) fail("no response in cycle 13");
        else begin
          if (rsp.status != s.expect_status)
            fail($sformatf("command status %0d, expected %0d", rsp.status, s.expect_status));
          if (s.expect_status == TBL_OK && s.op.op == TBL_OP_READ) begin
            if (rsp.data[2:0] != s.expect_words)
              fail($sformatf("read %h, expected %h", rsp.data[2:0], s.expect_words));
            if (s.check_state && (rsp.data[3][16:0] != s.expect_state[16:0] ||
                                  rsp.data[4] != s.expect_history))
              fail($sformatf("function %0d state %h %h, expected %h %h", s.op.index,
                             rsp.data[3], rsp.data[4], s.expect_state, s.expect_history));
            if (s.check_balance && $signed(rsp.data[5]) != s.expect_balance)
              fail($sformatf("balance %0d, expected %0d", $signed(rsp.data[5]),
                             s.expect_balance));
          end
        end
      end else if (rsp_valid) begin
        fail("response without a command");
      end
      if (issued_valid[at]) in_flight--;
      issued_valid[at] = 0;

      // cycle 0
      at = slot_at(0);
      s = empty_slot();
      if (pending.size() != 0) s = pending.pop_front();
      issued[at] = apply_model(s);
      issued_valid[at] = s.frame || s.cmd;
      if (issued_valid[at]) in_flight++;
      op <= s.cmd ? s.op : '0;
      maint_slot <= !s.frame;

      // cycle 7 and cycle 12
      at = slot_at(7);
      early_valid <= issued_valid[at] && issued[at].frame;
      early_rec <= record_of(issued[at].fr, 0);
      at = slot_at(12);
      in_valid <= issued_valid[at] && issued[at].frame;
      in_rec <= record_of(issued[at].fr, 1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      count_event(recovery_ev);
      count_event(individual_ev);
      if (recovery_ev.valid && recovery_ev.inc[6]) begin
        reset_cycles[recovery_ev.index[FRER_W-1:0]].push_back(cycle);
      end
      if (seqgen_ev.valid && seqgen_ev.inc[0]) seen_generated[seqgen_ev.index[FRER_W-1:0]]++;
      if (irq_latent) latent_pulses++;
    end
  end

  function automatic void count_event(family_ev_t ev);
    if (ev.valid) begin
      for (int n = 0; n < ROW_COUNTERS; n++) begin
        if (ev.inc[n]) begin
          seen_counters[ev.index[FRER_W-1:0]][n] += ev.add_bytes[n] ? longint'(ev.bytes) : 1;
        end
      end
    end
  endfunction

  // the model sees every slot in the order of the pipeline
  function automatic slot_t apply_model(slot_t s);
    int seq_num;
    int f;
    ref_cfg_t c;
    if (s.frame) begin
      s.expect_discard = model.frame(s.fr, cycle, seq_num);
      s.expect_seq = seq_num;
    end else if (s.cmd && s.expect_status == TBL_OK) begin
      f = int'(s.op.index);
      if (s.op.table_id == TBL_RECOVERY && s.op.op == TBL_OP_WRITE) begin
        c.match = s.op.data[0][0];
        c.take_no_seq = s.op.data[0][1];
        c.latent_enable = s.op.data[0][2];
        c.history = int'(s.op.data[0][13:8]);
        c.paths = int'(s.op.data[0][18:16]);
        c.reset_period = int'(s.op.data[1][15:0]);
        c.latent_diff = int'(s.op.data[1][31:16]);
        c.latent_period = int'(s.op.data[2][15:0]);
        c.latent_reset_period = int'(s.op.data[2][31:16]);
        model.write_cfg(f, c, cycle);
      end else if (s.op.table_id == TBL_RECOVERY) begin
        int role;
        role = s.op.data[7][0] ? INDIVIDUAL_ROLE : SEQ_ROLE;
        c = model.cfg[f];
        model.age(role, f, cycle);
        s.expect_words = '0;
        s.expect_words[0] = {13'd0, 3'(c.paths), 2'd0, 6'(c.history), 5'd0, c.latent_enable,
                             c.take_no_seq, c.match};
        s.expect_words[1] = {16'(c.latent_diff), 16'(c.reset_period)};
        s.expect_words[2] = {16'(c.latent_reset_period), 16'(c.latent_period)};
        s.expect_state = {15'd0, model.state[role][f].take_any, 16'(model.state[role][f].recov)};
        s.expect_history = model.state[role][f].seen;
        s.expect_balance = model.state[role][f].balance;
      end else if (s.op.table_id == TBL_SEQGEN && s.op.op == TBL_OP_WRITE) begin
        model.number[f] = int'(s.op.data[0][15:0]);
      end else begin
        s.expect_words = '0;
        s.expect_words[0] = 32'(model.number[f]);
      end
    end
    return s;
  endfunction

  // stimulus
  task automatic send(ref_frame_t fr);
    slot_t s;
    s = empty_slot();
    s.frame = 1;
    s.fr = fr;
    pending.push_back(s);
  endtask

  task automatic idle(int cycles);
    slot_t s;
    s = empty_slot();
    repeat (cycles) pending.push_back(s);
  endtask

  task automatic drain();
    while (pending.size() != 0 || in_flight != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic command(tbl_id_e table_id, tbl_op_e operation, int index,
                         bit [TBL_DATA_WORDS-1:0][31:0] data, tbl_status_e status,
                         bit check_state = 0, bit check_balance = 0);
    slot_t s;
    s = empty_slot();
    s.cmd = 1;
    s.op.kind = MAINT_UNIT_CMD;
    s.op.table_id = table_id;
    s.op.op = operation;
    s.op.index = 16'(index);
    s.op.data = data;
    s.expect_status = status;
    s.check_state = check_state;
    s.check_balance = check_balance;
    pending.push_back(s);
    // one command at a time, as the maintenance scheduler runs them
    idle(14);
  endtask

  function automatic bit [TBL_DATA_WORDS-1:0][31:0] recovery_words(
      bit match, int history, bit take_no_seq = 0, int reset_period = 0, bit latent = 0,
      int paths = 2, int diff = 0, int latent_period = 0, int latent_reset = 0);
    bit [TBL_DATA_WORDS-1:0][31:0] data;
    data = '0;
    data[0] = {13'd0, 3'(paths), 2'd0, 6'(history), 5'd0, latent, take_no_seq, match};
    data[1] = {16'(diff), 16'(reset_period)};
    data[2] = {16'(latent_reset), 16'(latent_period)};
    return data;
  endfunction

  task automatic configure(int f, bit match, int history, bit take_no_seq = 0,
                           int reset_period = 0, bit latent = 0, int paths = 2, int diff = 0,
                           int latent_period = 0, int latent_reset = 0);
    command(TBL_RECOVERY, TBL_OP_WRITE, f,
            recovery_words(match, history, take_no_seq, reset_period, latent, paths, diff,
                           latent_period, latent_reset), TBL_OK);
  endtask

  task automatic read_state(int f, bit individual);
    bit [TBL_DATA_WORDS-1:0][31:0] data;
    data = '0;
    data[7][0] = individual;
    command(TBL_RECOVERY, TBL_OP_READ, f, data, TBL_OK, 1, !individual);
  endtask

  function automatic ref_frame_t seq_frame(int f, int seq, bit has_seq = 1, bit discarded = 0);
    ref_frame_t fr;
    fr = '{hit: 1, recovery_valid: 1, recovery: f, has_seq: has_seq, seq: seq & 32'hFFFF,
           discarded: discarded, default: 0};
    return fr;
  endfunction

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    @(negedge clk);
    frer_bus.wr_valid <= 1'b1;
    frer_bus.wr_addr <= addr;
    frer_bus.wr_data <= data;
    frer_bus.wr_strb <= strobe;
    @(negedge clk);
    frer_bus.wr_valid <= 1'b0;
    while (!frer_bus.wr_ack) @(negedge clk);
    if (frer_bus.wr_err) fail($sformatf("write of %h failed", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    @(negedge clk);
    frer_bus.rd_valid <= 1'b1;
    frer_bus.rd_addr <= addr;
    @(negedge clk);
    frer_bus.rd_valid <= 1'b0;
    while (!frer_bus.rd_ack) @(negedge clk);
    if (frer_bus.rd_err != expect_err) fail($sformatf("read of %h: error %0d", addr, frer_bus.rd_err));
    data = frer_bus.rd_data;
  endtask

  task automatic compare_counters(string phase);
    longint totals[ROW_COUNTERS];
    drain();
    model.age_all(cycle);
    for (int f = 0; f < FUNCTIONS; f++) begin
      for (int n = 0; n < ROW_COUNTERS; n++) begin
        if (n == 7 && model.cfg[f].latent_enable) continue;
        if (seen_counters[f][n] != model.counters[f][n])
          fail($sformatf("%s: function %0d counter %0d is %0d, expected %0d", phase, f, n,
                         seen_counters[f][n], model.counters[f][n]));
      end
      if (seen_generated[f] != model.generated[f])
        fail($sformatf("%s: generator %0d counted %0d, expected %0d", phase, f,
                       seen_generated[f], model.generated[f]));
    end
    if (model.ambiguous != 0) fail($sformatf("%s: stimulus near a reset boundary", phase));
    for (int n = 0; n < ROW_COUNTERS; n++) begin
      totals[n] = 0;
      for (int f = 0; f < FUNCTIONS; f++) totals[n] += seen_counters[f][n];
    end
    $display("%s: cycle %0d, frames checked %0d, counters %p", phase, cycle, checked, totals);
  endtask

  // the algorithms on one function, with in-order, duplicate, out-of-order, rogue and tagless
  task automatic algorithm_case(int f, bit match, int history);
    int numbers[$];
    configure(f, match, history, 0);
    for (int n = 100; n < 140; n++) numbers.push_back(n);
    numbers.push_back(120);
    numbers.push_back(139);
    numbers.push_back(139 - history + 1);
    numbers.push_back(139 - history);
    numbers.push_back(139 + history);
    numbers.push_back(141);
    numbers.push_back(140);
    numbers.push_back(140);
    numbers.push_back(145);
    numbers.push_back(143);
    numbers.push_back(145 - history);
    numbers.push_back(145 + history - 1);
    for (int k = 0; k < numbers.size(); k++) begin
      send(seq_frame(f, numbers[k]));
      if (k % 3 == 0) idle(1);
    end
    send(seq_frame(f, 0, 0));
    configure(f + 1, match, history, 1);
    send(seq_frame(f + 1, 7));
    send(seq_frame(f + 1, 0, 0));
    send(seq_frame(f + 1, 7));
    read_state(f, 0);
    read_state(f + 1, 0);
  endtask

  // a match function in both roles after its TakeAny pass, at the history lengths that fit
  task automatic match_history_case(int f);
    ref_frame_t fr;
    int lengths[3] = '{8, 26, 30};
    for (int k = 0; k < 3; k++) begin
      if (lengths[k] <= FRER_HISTORY) begin
        configure(f + k, 1, lengths[k]);
        fr = seq_frame(f + k, 4000 + k);
        fr.indiv_valid = 1;
        fr.indiv = f + k;
        send(fr);
        read_state(f + k, 0);
        read_state(f + k, 1);
      end
    end
    drain();
  endtask

  // copies of each number from two ports, alternately first, hitting one function back to back
  task automatic back_to_back_case(int f, bit match);
    configure(f, match, FRER_HISTORY);
    for (int n = 0; n < 300; n++) begin
      send(seq_frame(f, 1000 + n));
      send(seq_frame(f, 1000 + n));
      if (n % 7 == 3) send(seq_frame(f, 1000 + n - 1));
    end
    read_state(f, 0);
  endtask

  // two frames of one function at every distance through the read-to-decision stages, the
  // second one a duplicate or the next number; from the recovery pipeline model's counterexample
  task automatic distance_case(int f, bit match);
    configure(f, match, FRER_HISTORY);
    for (int gap = 0; gap <= 7; gap++) begin
      send(seq_frame(f, 2000 + 2 * gap));
      idle(gap);
      send(seq_frame(f, 2000 + 2 * gap));
      idle(gap);
      send(seq_frame(f, 2000 + 2 * gap + 1));
      idle(3);
    end
    read_state(f, 0);
  endtask

  // review case S1: the first copy was discarded by the meter, the second must pass
  task automatic s1_case(int f);
    configure(f, 0, FRER_HISTORY);
    for (int n = 0; n < 50; n++) begin
      send(seq_frame(f, 500 + n, 1, n % 2 == 0));
      send(seq_frame(f, 500 + n, 1, 0));
      if (n % 5 == 0) idle(2);
    end
    read_state(f, 0);
  endtask

  // an individual function per member stream ahead of one sequence function
  task automatic individual_case(int first, int seq_function);
    ref_frame_t fr;
    configure(first, 1, FRER_HISTORY);
    configure(first + 1, 1, FRER_HISTORY);
    configure(seq_function, 0, FRER_HISTORY);
    for (int n = 0; n < 120; n++) begin
      for (int member = 0; member < 2; member++) begin
        fr = seq_frame(seq_function, 3000 + n);
        fr.indiv_valid = 1;
        fr.indiv = first + member;
        send(fr);
        // a member that repeats its own frame
        if (member == 1 && n % 9 == 0) send(fr);
      end
    end
    fr = seq_frame(seq_function, 0, 0);
    fr.indiv_valid = 1;
    fr.indiv = first;
    send(fr);
    fr.recovery_valid = 0;
    fr.has_seq = 1;
    fr.seq = 5000;
    send(fr);
    read_state(first, 1);
    read_state(first + 1, 1);
    read_state(seq_function, 0);
  endtask

  // numbers wrap at 65,535 with 65,535 lost, then a reset timeout around the wrap
  task automatic wrap_case(int f, bit match);
    int reset_ticks;
    reset_ticks = 40;
    configure(f, match, FRER_HISTORY, 0, reset_ticks);
    for (int n = 65520; n < 65535; n++) send(seq_frame(f, n));
    for (int n = 0; n < 40; n++) begin
      send(seq_frame(f, n));
      send(seq_frame(f, n));
    end
    idle(FRER_HISTORY);
    read_state(f, 0);
    idle(reset_ticks * TICK + 2 * TICK + 3000);
    read_state(f, 0);
    send(seq_frame(f, 65534));
    send(seq_frame(f, 65535));
    send(seq_frame(f, 65534));
    send(seq_frame(f, 0));
    send(seq_frame(f, 2));
    send(seq_frame(f, 0));
    idle(reset_ticks * TICK - 4 * TICK);
    send(seq_frame(f, 3));
    idle(reset_ticks * TICK + 2 * TICK + 3000);
    send(seq_frame(f, 65533));
    send(seq_frame(f, 65533));
    read_state(f, 0);
  endtask

  // generators: numbering, wrap, software reset, back-to-back frames
  task automatic seqgen_case(int g);
    ref_frame_t fr;
    bit [TBL_DATA_WORDS-1:0][31:0] data;
    data = '0;
    data[0] = 32'd65530;
    command(TBL_SEQGEN, TBL_OP_WRITE, g, data, TBL_OK);
    fr = '{hit: 1, seqgen_valid: 1, seqgen: g, default: 0};
    for (int n = 0; n < 12; n++) send(fr);
    command(TBL_SEQGEN, TBL_OP_READ, g, '0, TBL_OK);
    command(TBL_SEQGEN, TBL_OP_WRITE, g, '0, TBL_OK);
    for (int n = 0; n < 5; n++) begin
      send(fr);
      idle(n);
    end
    // a discarded frame takes no number
    fr.recovery_valid = 1;
    fr.recovery = g;
    configure(g, 0, FRER_HISTORY);
    fr.has_seq = 1;
    fr.seq = 9;
    send(fr);
    send(fr);
    fr.discarded = 1;
    fr.seq = 10;
    send(fr);
    fr.discarded = 0;
    send(fr);
    command(TBL_SEQGEN, TBL_OP_READ, g, '0, TBL_OK);
  endtask

  task automatic bad_command_case();
    command(TBL_RECOVERY, TBL_OP_WRITE, 3, recovery_words(0, 1), TBL_BAD_ARG);
    command(TBL_RECOVERY, TBL_OP_WRITE, 3, recovery_words(0, FRER_HISTORY + 1), TBL_BAD_ARG);
    command(TBL_RECOVERY, TBL_OP_WRITE, 3, recovery_words(0, 2, 0, 0, 0, 0), TBL_BAD_ARG);
    command(TBL_RECOVERY, TBL_OP_WRITE, 512, recovery_words(0, 2), TBL_BAD_ARG);
    command(TBL_RECOVERY, TBL_OP_ADD, 3, recovery_words(0, 2), TBL_BAD_ARG);
    command(TBL_SEQGEN, TBL_OP_DELETE, 3, '0, TBL_BAD_ARG);
  endtask

  // random traffic on a few functions: copies on two paths, reordering, losses, drops
  task automatic random_case();
    ref_frame_t fr;
    int next_number[8];
    int f;
    for (int k = 0; k < 8; k++) begin
      configure(200 + k, k % 3 == 0, k % 2 == 0 ? 2 : FRER_HISTORY, k % 4 == 1);
      configure(300 + k, 1, FRER_HISTORY);
      next_number[k] = $urandom_range(0, 65535);
    end
    for (int n = 0; n < RANDOM_FRAMES; n++) begin
      f = $urandom_range(0, 7);
      fr = seq_frame(200 + f, next_number[f] - $urandom_range(0, 3) + $urandom_range(0, 1));
      if ($urandom_range(0, 40) == 0) fr.seq = $urandom_range(0, 65535);
      fr.has_seq = $urandom_range(0, 30) != 0;
      fr.discarded = $urandom_range(0, 15) == 0;
      fr.indiv_valid = $urandom_range(0, 3) == 0;
      fr.indiv = 300 + f;
      fr.seqgen_valid = $urandom_range(0, 3) == 0;
      fr.seqgen = f;
      if ($urandom_range(0, 2) == 0) next_number[f] = (next_number[f] + 1) & 32'hFFFF;
      send(fr);
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
      if (n % 2000 == 999) read_state(200 + f, 0);
    end
  endtask

  // latent errors: two good paths, then one path lost, then the reset period clears the error
  task automatic latent_case(int f);
    logic [31:0] value;
    int pulses;
    configure(f, 0, FRER_HISTORY, 0, 0, 1, 2, 3, 4, 200);
    for (int n = 0; n < 20; n++) begin
      send(seq_frame(f, 7000 + n));
      send(seq_frame(f, 7000 + n));
    end
    drain();
    pulses = latent_pulses;
    idle(8 * TICK + 2200);
    drain();
    if (latent_pulses != pulses) fail("latent error with every path working");
    for (int n = 20; n < 30; n++) send(seq_frame(f, 7000 + n));
    idle(5 * TICK + 2200);
    drain();
    if (latent_pulses == pulses) fail("no latent error with one path lost");
    reg_read(12'h004, value);
    if (value != {1'b1, 22'd0, 9'(f)}) fail($sformatf("FRER_LATENT %h", value));
    idle(202 * TICK + 2200);
    drain();
    model.state[SEQ_ROLE][f].balance = 0;
    reg_write(12'h004, 32'h8000_0000);
    pulses = latent_pulses;
    idle(10 * TICK + 2200);
    drain();
    reg_read(12'h004, value);
    if (value[31] || latent_pulses != pulses) fail("latent error after the latent reset");
    read_state(f, 0);
    drain();
    if (seen_counters[f][7] == 0) fail("no latent error reset counted");
  endtask

  // seven paths and no latent test or reset: the passed frames drive the balance to its upper limit,
  // and duplicates then take it down from there
  task automatic balance_limit_case(int f);
    configure(f, 0, FRER_HISTORY, 0, 0, 1, 7);
    for (int n = 0; n < 87400; n++) send(seq_frame(f, n));
    drain();
    read_state(f, 0);
    for (int n = 0; n < 10; n++) send(seq_frame(f, 87399 - n));
    drain();
    read_state(f, 0);
    drain();
  endtask

  // one function named both as individual and as sequence function adds both outcomes to its row
  task automatic same_function_case(int f);
    ref_frame_t fr;
    configure(f, 0, FRER_HISTORY);
    for (int n = 0; n < 60; n++) begin
      fr = seq_frame(f, 8000 + n - (n % 5 == 4 ? 3 : 0));
      fr.indiv_valid = 1;
      fr.indiv = f;
      send(fr);
      if (n % 3 == 0) send(fr);
      if (n % 7 == 0) idle(1);
    end
    read_state(f, 0);
    read_state(f, 1);
  endtask

  // nine frames in every ten slots, the most the receive rules allow for long, on streams
  // with an individual function per path and a sequence function; every function has a latent
  // reset period of one tick, so every scan visit of a sequence state counts, and functions
  // left idle after one frame must be reset within the scan bound
  task automatic full_load_case();
    ref_frame_t fr;
    int next_number[8];
    bit path[8];
    longint first_cycle;
    longint latest;
    longint earliest;
    longint worst;
    int slot;
    int stream;
    for (int f = 0; f < FUNCTIONS; f++) begin
      if (f >= FIRST_TIMED && f < FIRST_TIMED + TIMED) begin
        configure(f, 0, FRER_HISTORY, 0, RESET_TICKS, 1, 2, 1000, 0, 1);
      end else begin
        configure(f, f % 2 == 1, FRER_HISTORY, 0, 0, 1, 2, 1000, 0, 1);
      end
    end
    drain();
    for (int f = 0; f < FUNCTIONS; f++) reset_cycles[f].delete();
    for (int k = 0; k < 8; k++) begin
      next_number[k] = $urandom_range(0, 65535);
      path[k] = 0;
    end
    first_cycle = cycle + longint'(pending.size());
    slot = 0;
    for (int f = FIRST_TIMED; f < FIRST_TIMED + TIMED; f++) begin
      if (slot % 10 == 9) begin
        idle(1);
        slot++;
      end
      send(seq_frame(f, f));
      slot++;
    end
    while (slot < LOAD_CYCLES) begin
      if (slot % 10 == 9) begin
        idle(1);
      end else begin
        stream = $urandom_range(0, 7);
        fr = seq_frame(100 + stream, next_number[stream]);
        fr.indiv_valid = 1;
        fr.indiv = 110 + 2 * stream + int'(path[stream]);
        if ($urandom_range(0, 20) == 0) fr.seq = (fr.seq + 1) & 32'hFFFF;
        if (path[stream]) next_number[stream] = (next_number[stream] + 1) & 32'hFFFF;
        path[stream] = !path[stream];
        send(fr);
      end
      slot++;
    end
    drain();

    // the timed functions passed their one frame in the first slots of the load
    worst = 0;
    for (int f = FIRST_TIMED; f < FIRST_TIMED + TIMED; f++) begin
      earliest = first_cycle + longint'(EARLIEST_RESET);
      latest = first_cycle + longint'(LATEST_RESET);
      if (reset_cycles[f].size() != 1) begin
        fail($sformatf("function %0d: %0d resets under load, expected 1", f,
                       reset_cycles[f].size()));
      end else if (reset_cycles[f][0] < earliest || reset_cycles[f][0] > latest) begin
        fail($sformatf("function %0d: reset in cycle %0d, outside %0d to %0d", f,
                       reset_cycles[f][0], earliest, latest));
      end else if (reset_cycles[f][0] - first_cycle > worst) begin
        worst = reset_cycles[f][0] - first_cycle;
      end
    end
    $display("full load: %0d resets, the last %0d cycles after the first frame, bound %0d", TIMED,
             worst, latest - first_cycle);
  endtask

  initial begin
    logic [31:0] value;
    int clear_cycles;
    model = new(FRER_HISTORY);
    model.tick_cycles = longint'(TICK);
    model.reset_margin = longint'(2 * TICK + 2100);
    errors = 0;
    latent_pulses = 0;
    in_flight = 0;
    checked = 0;
    for (int f = 0; f < FUNCTIONS; f++) begin
      for (int n = 0; n < ROW_COUNTERS; n++) seen_counters[f][n] = 0;
      seen_generated[f] = 0;
    end
    frer_bus.wr_valid = 1'b0;
    frer_bus.rd_valid = 1'b0;
    frer_bus.wr_addr = '0;
    frer_bus.wr_data = '0;
    frer_bus.wr_strb = '0;
    frer_bus.rd_addr = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    clear_cycles = 0;
    while (!clear_done) begin
      @(posedge clk);
      clear_cycles++;
      if (clear_cycles > CLEAR_BOUND) $fatal(1, "initialization took more than %0d cycles", CLEAR_BOUND);
    end
    $display("cleared after %0d cycles", clear_cycles);
    reg_read(12'h000, value);
    if (value != 32'd390625) fail($sformatf("FRER_TICK resets to %0d", value));

    // byte strobes
    reg_write(12'h000, 32'hFFFF_FFAB, 4'b0001);
    reg_read(12'h000, value);
    if (value != ((32'd390625 & ~32'hFF) | 32'hAB)) begin
      fail($sformatf("FRER_TICK after a low byte write is %h", value));
    end
    reg_write(12'h000, 32'hFF12_34FF, 4'b0110);
    reg_read(12'h000, value);
    if (value != 32'h0012_34AB) fail($sformatf("FRER_TICK after a middle byte write is %h", value));
    // the two low address bits are ignored
    reg_write(12'h002, 32'hFFFF_FF5C, 4'b0001);
    reg_read(12'h003, value);
    if (value != 32'h0012_345C) fail($sformatf("FRER_TICK at byte address 2 is %h", value));
    reg_write(12'h000, TICK);
    reg_read(12'h010, value, 1);

    bad_command_case();
    algorithm_case(10, 0, 2);
    algorithm_case(12, 1, 2);
    if (FRER_HISTORY >= 32) begin
      algorithm_case(14, 0, 32);
      algorithm_case(16, 1, 32);
    end else begin
      algorithm_case(14, 0, FRER_HISTORY);
      algorithm_case(16, 1, FRER_HISTORY);
    end
    compare_counters("algorithms");
    match_history_case(80);
    compare_counters("match history");
    back_to_back_case(20, 0);
    back_to_back_case(21, 1);
    s1_case(22);
    distance_case(23, 0);
    distance_case(24, 1);
    individual_case(30, 32);
    seqgen_case(40);
    compare_counters("back to back, S1, individual, generators");
    wrap_case(50, 0);
    wrap_case(51, 1);
    compare_counters("wrap with reset timeout");
    random_case();
    compare_counters("random");
    latent_case(60);
    compare_counters("latent");
    balance_limit_case(61);
    compare_counters("balance limit");
    same_function_case(70);
    compare_counters("one function in both roles");
    full_load_case();
    compare_counters("full load");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
