module tb_nt_sched;
  import nt_pkg::*;

  parameter int GCL_DEPTH = 64;

  localparam int NUM_PORTS = 4;
  localparam int NUM_BANKS = NUM_PORTS / 2;
  localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1;
  localparam int CELLS_PER_BANK = TOTAL_CELLS / NUM_BANKS;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MAC_GAP = 3;
  localparam int OPEN_TO_START = 7;
  localparam longint NS_PER_SEC = 1_000_000_000;
  localparam longint LEAD_NS = 2048;
  localparam int CBS_WINDOW = 400_000;
  localparam real CBS_TOLERANCE = 0.005;

  // register offsets of the scheduler region
  localparam int GATE_CTRL = 'h00;
  localparam int GATE_STATUS = 'h04;
  localparam int ADMIN_BASE_NS = 'h08;
  localparam int ADMIN_BASE_SEC_LO = 'h0C;
  localparam int ADMIN_BASE_SEC_HI = 'h10;
  localparam int ADMIN_CYCLE_TIME = 'h14;
  localparam int ADMIN_CYCLE_EXT = 'h18;
  localparam int ADMIN_LIST_LENGTH = 'h1C;
  localparam int GCL_INDEX = 'h20;
  localparam int GCL_DATA0 = 'h24;
  localparam int GCL_DATA1 = 'h28;
  localparam int IDLE_SLOPE = 'h40;
  localparam int HI_CREDIT = 'h60;
  localparam int LO_CREDIT = 'h80;
  localparam int CREDIT = 'hA0;

  localparam int OP_SET = 0;
  localparam int OP_HOLD = 1;
  localparam int OP_RELEASE = 2;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  port_mask_t desc_avail;
  port_mask_t link_fault;
  port_cnt_ev_t [MAX_DEST-1:0] cnt_ev;
  logic clear_done;
  logic [MAX_PORTS-1:0] hold_request;
  nt_mm_pkg::preempt_state_t [MAX_PORTS-1:0] preempt_state;
  logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] irq_event;

  nt_time_if time_now ();
  nt_enq_if enq ();
  nt_bank_rd_if #(.NB(NUM_BANKS)) bank_rd ();
  nt_free_if #(.NB(NUM_BANKS)) cell_free ();
  nt_credit_if #(.N(NUM_CHANNELS)) credit ();
  nt_stream_bus_if #(.N(NUM_CHANNELS)) tx ();
  nt_reg_bus_if sched_bus ();
  nt_reg_bus_if edit_bus ();

  assign edit_bus.wr_valid = 1'b0;
  assign edit_bus.wr_addr  = '0;
  assign edit_bus.wr_data  = '0;
  assign edit_bus.wr_strb  = '0;
  assign edit_bus.rd_valid = 1'b0;
  assign edit_bus.rd_addr  = '0;

  nt_egress #(
      .NUM_PORTS(NUM_PORTS),
      .GCL_DEPTH(GCL_DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (clear_done),
      .cfg          (cfg),
      .time_in      (time_now.sink),
      .enq          (enq.sink),
      .desc_avail   (desc_avail),
      .bank_rd      (bank_rd.client),
      .free         (cell_free.source),
      .credit       (credit.source),
      .tx           (tx.source),
      .link_fault   (link_fault),
      .preempt_state(preempt_state),
      .sched_bus    (sched_bus.device),
      .edit_bus     (edit_bus.device),
      .hold_request (hold_request),
      .irq_event    (irq_event),
      .cnt_ev       (cnt_ev),
      .clear_done   (clear_done)
  );

  // close times of every port's gate list, for the report of frames left
  nt_sched_pkg::time_left_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] gate_close;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gate_close
    assign gate_close[p] = dut.g_dest[p].g_used.u_dest.g_gates.gate_close;
  end

  nt_egress_bind egress_binds ();
  nt_sched_bind sched_binds ();
  nt_reg_bus_bind reg_bus_binds ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // PTP time: 2.56 ns a cycle with the time base's fraction, and sets or offsets on request

  longint tau;
  logic [8:0] step;
  logic [31:0] frac;
  logic jump;
  bit jump_request;
  longint jump_amount;

  always @(posedge clk) begin
    logic [32:0] sum;
    tau  <= tau + longint'(step) + (jump_request ? jump_amount : 0);
    jump <= jump_request;
    if (jump_request) begin
      jump_request = 1'b0;
    end
    sum = {1'b0, frac} + 33'h0_8F5C_28F6;
    frac <= sum[31:0];
    step <= 9'd2 + 9'(sum[32]);
  end

  assign time_now.now.sec = 48'(tau / NS_PER_SEC);
  assign time_now.now.ns = 32'(tau % NS_PER_SEC);
  assign time_now.step_ns = step;
  assign time_now.step_ns_next = 9'd2 + 9'(({1'b0, frac} + 33'h0_8F5C_28F6) >> 32);
  assign time_now.jump = jump;

  // buffer model: cells chained per bank, data unchecked here

  cell_t mem_link[NUM_BANKS][CELLS_PER_BANK];
  int unsigned free_list[NUM_BANKS][$];
  logic [NUM_BANKS-1:0] rsp_valid_pipe[2];
  cell_t [NUM_BANKS-1:0] rsp_link_pipe[2];

  task automatic reset_memory();
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_list[b].delete();
      for (int i = 0; i < CELLS_PER_BANK; i++) free_list[b].push_back(i);
    end
  endtask

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rsp_valid_pipe[0][b] <= bank_rd.req_valid[b];
      rsp_valid_pipe[1][b] <= rsp_valid_pipe[0][b];
      rsp_link_pipe[0][b]  <= mem_link[b][bank_rd.req_cell[b]];
      rsp_link_pipe[1][b]  <= rsp_link_pipe[0][b];
    end
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (cell_free.valid[b]) free_list[b].push_back(int'(cell_free.cell_index[b]));
      end
    end
  end

  assign bank_rd.rsp_valid = rsp_valid_pipe[1];
  assign bank_rd.rsp_link  = rsp_link_pipe[1];
  assign bank_rd.rsp_data  = '0;

  // frames

  class frame_c;
    int unsigned id;
    int unsigned port;
    int unsigned tclass;
    int unsigned length;
    longint enq_cycle;
    longint start_cycle;
    longint start_time;
    longint end_cycle;
  endclass

  frame_c frames[int unsigned];
  int unsigned next_id;
  int unsigned queued[NUM_PORTS][NUM_CLASSES];
  int unsigned sent_frames;

  task automatic enqueue(int port, int tclass, int unsigned length);
    frame_c f = new();
    desc_t d = '0;
    int fb = int'($urandom_range(NUM_BANKS - 1));
    int unsigned cells = (length + CELL_BYTES - 1) / CELL_BYTES;
    int unsigned index_of[$];
    while (!desc_avail[port]) @(negedge clk);
    f.id = ++next_id;
    f.port = port;
    f.tclass = tclass;
    f.length = length;
    f.enq_cycle = cycle;
    for (int unsigned k = 0; k < cells; k++) begin
      index_of.push_back(free_list[(fb+k)%NUM_BANKS].pop_front());
    end
    for (int unsigned k = 0; k < cells; k++) begin
      if (k + NUM_BANKS < cells) begin
        mem_link[(fb+k)%NUM_BANKS][index_of[k]] = cell_t'(index_of[k+NUM_BANKS]);
      end
    end
    for (int unsigned k = 0; k < cells && k < NUM_BANKS; k++) begin
      d.frame.first_cell[(fb+k)%NUM_BANKS] = cell_t'(index_of[k]);
    end
    d.frame.first_bank = BANK_W'(fb);
    d.frame.cells = FRAME_CELLS_W'(cells);
    d.length = LEN_W'(length);
    d.copies = 4'd1;
    d.edit.no_edit = 1'b1;
    d.ts.ns = f.id;
    frames[f.id] = f;
    queued[port][tclass]++;
    enq.valid = 1'b1;
    enq.dest = port_mask_t'(1) << port;
    enq.desc = d;
    enq.tclass = '0;
    enq.tclass[port] = CLASS_W'(tclass);
    @(negedge clk);
    enq.valid = 1'b0;
  endtask

  // reference gate schedule, written from the interface reference

  class list_c;
    int unsigned states[$];
    int unsigned op[$];
    longint interval[$];
    longint cycle_time;
    longint cycle_ext;
    longint base;
  endclass

  class install_c;
    list_c  list;
    longint start;
    longint shift;
    bit     replacement;
  endclass

  install_c installs[NUM_PORTS][$];
  bit gates_enabled[NUM_PORTS];
  bit ref_hold[NUM_PORTS];
  longint ref_key[NUM_PORTS];

  function automatic longint first_start(list_c l, longint earliest);
    longint n;
    if (l.base >= earliest) return l.base;
    n = (earliest - l.base + l.cycle_time - 1) / l.cycle_time;
    return l.base + n * l.cycle_time;
  endfunction

  // entry in effect at time t of the port's timeline, or -1 for no list
  function automatic void ref_entry(int p, longint t, output int inst, output longint key,
                                    output int entry);
    install_c in;
    longint   x;
    longint   k;
    longint   position;
    longint   sum;
    longint   next_start;
    inst  = -1;
    entry = -1;
    key   = -1;
    for (int i = 0; i < installs[p].size(); i++) begin
      if (installs[p][i].start <= t) inst = i;
    end
    if (inst < 0) return;
    in = installs[p][inst];
    x  = t - in.shift;
    k  = (x - (in.start - in.shift)) / in.list.cycle_time;
    // a cycle end within the extension of the next swap holds the states in effect
    if (inst + 1 < installs[p].size()) begin
      next_start = installs[p][inst+1].start - in.shift;
      for (longint j = 1; j <= k; j++) begin
        longint boundary = in.start - in.shift + j * in.list.cycle_time;
        if (next_start - boundary <= in.list.cycle_ext) begin
          k = j - 1;
          x = boundary - 1;
          break;
        end
      end
    end
    position = x - (in.start - in.shift) - k * in.list.cycle_time;
    sum = 0;
    entry = in.list.states.size() - 1;
    for (int e = 0; e < in.list.states.size(); e++) begin
      sum += in.list.interval[e];
      if (position < sum) begin
        entry = e;
        break;
      end
    end
    key = (longint'(inst) << 48) + (k << 10) + longint'(entry);
  endfunction

  function automatic int unsigned ref_states(int p, longint t);
    int inst;
    int entry;
    longint key;
    if (!gates_enabled[p]) return 'hFF;
    ref_entry(p, t, inst, key, entry);
    if (inst < 0) return 'hFF;
    return installs[p][inst].list.states[entry];
  endfunction

  bit check_gates;
  int unsigned gate_checks;
  int unsigned gate_changes;
  logic [NUM_PORTS-1:0][7:0] last_states;

  // every cycle: gate states and hold against the reference
  always @(negedge clk) begin
    if (rst_n && check_gates) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int inst;
        int entry;
        longint key;
        automatic int unsigned expect_states = ref_states(p, tau);
        if (gates_enabled[p]) begin
          ref_entry(p, tau, inst, key, entry);
          if (inst >= 0 && key != ref_key[p]) begin
            automatic int unsigned op = installs[p][inst].list.op[entry];
            if (op == OP_HOLD) ref_hold[p] = 1'b1;
            if (op == OP_RELEASE) ref_hold[p] = 1'b0;
            ref_key[p] = key;
          end
        end
        if (dut.gate_open[p] != 8'(expect_states)) begin
          fail($sformatf(
               "port %0d time %0d: gate states %02x, expected %02x",
               p,
               tau,
               dut.gate_open[p],
               expect_states
               ));
        end
        if (hold_request[p] != (gates_enabled[p] && ref_hold[p])) begin
          fail($sformatf(
               "port %0d time %0d: hold %0b, expected %0b", p, tau, hold_request[p], ref_hold[p]));
        end
        if (dut.gate_open[p] != last_states[p]) gate_changes++;
        last_states[p] = dut.gate_open[p];
        gate_checks++;
      end
    end
  end

  // MAC model: express first at frame boundaries, no preemption, preemptable held on request.
  // The port's preemption state follows the model, or is set by a scenario, which can also make
  // an express sop wait a number of cycles as though for the cut of a preemptable frame.
  nt_mm_pkg::preempt_state_t [MAX_PORTS-1:0] model_preempt;
  nt_mm_pkg::preempt_state_t [MAX_PORTS-1:0] forced_preempt;
  bit preempt_forced[NUM_PORTS];
  int express_wait[NUM_PORTS];
  int express_waited[NUM_PORTS];

  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_preempt_state
    if (p < NUM_PORTS) begin : g_port
      assign preempt_state[p] = preempt_forced[p] ? forced_preempt[p] : model_preempt[p];
    end else begin : g_absent
      assign preempt_state[p] = '0;
    end
  end

  int active_channel[NUM_PORTS];
  int gap[NUM_PORTS];
  logic [NUM_CHANNELS-1:0] mac_ready;
  longint channel_bytes[NUM_CHANNELS];
  int unsigned class_bytes[NUM_PORTS][NUM_CLASSES];
  longint class_bits[NUM_PORTS][NUM_CLASSES];
  int unsigned active_class[NUM_PORTS];
  int unsigned class_frames[NUM_PORTS][NUM_CLASSES];
  int unsigned overrun_events;
  bit check_starts;
  int unsigned permit_refusals;
  int unsigned start_checks;
  longint last_start_cycle[NUM_PORTS][NUM_CLASSES];

  assign tx.ready = mac_ready;

  function automatic int unsigned start_duration(int unsigned length);
    return ((length + 12) * 82 + 255) / 256;
  endfunction

  function automatic void check_start(int p, int r);
    int unsigned id = tx.meta[r].ingress_ts.ns;
    frame_c f;
    if (!frames.exists(id)) begin
      fail($sformatf("channel %0d started unknown frame %0d", r, id));
      return;
    end
    f = frames[id];
    f.start_cycle = cycle;
    f.start_time = tau;
    last_start_cycle[p][f.tclass] = cycle;
    class_frames[p][f.tclass]++;
    if (check_starts) begin
      for (longint t = tau; t < tau + longint'(start_duration(32'(tx.meta[r].length))); t++) begin
        if (!ref_states(p, t) [f.tclass]) begin
          fail($sformatf(
               "port %0d class %0d frame %0d of %0d bytes started at %0d runs into a closed gate at %0d",
               p,
               f.tclass,
               id,
               f.length,
               tau,
               t
               ));
          break;
        end
      end
      start_checks++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_ready <= '0;
      model_preempt <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        active_channel[p] = -1;
        gap[p] = 0;
        express_waited[p] = 0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int e = 2 * p;
        automatic int r = -1;
        if (overrun_events < 32'hFFFF_FFFF && cnt_ev[p].inc[CNT_TX_OVERRUN]) overrun_events++;
        // a sop offered without its permit, whether the line is free or busy, since such a frame
        // goes back to its queue
        for (int m = 0; m < 2; m++) begin
          if (tx.valid[e+m] && tx.sop[e+m] && !tx.start_ok[e+m]) permit_refusals++;
        end
        if (active_channel[p] >= 0) begin
          automatic int a = active_channel[p];
          if (tx.valid[a] && mac_ready[a]) begin
            channel_bytes[a] += tx.eop[a] ? $countones(tx.keep[a]) : 8;
            class_bits[p][active_class[p]] += 8 * (tx.eop[a] ? $countones(
                tx.keep[a]
            ) : 8) + (tx.eop[a] ? 192 : 0);
            if (tx.eop[a]) begin
              automatic int unsigned id = tx.meta[a].ingress_ts.ns;
              active_channel[p] = -1;
              gap[p] = MAC_GAP;
              mac_ready[a] <= 1'b0;
              if (frames.exists(id)) begin
                frames[id].end_cycle = cycle;
                class_bytes[p][frames[id].tclass] += frames[id].length;
                queued[p][frames[id].tclass]--;
                frames.delete(id);
                sent_frames++;
              end
            end
          end
        end else if (gap[p] > 0) begin
          gap[p]--;
        end else begin
          if (tx.valid[e] && tx.sop[e] && tx.start_ok[e]) begin
            if (express_waited[p] >= express_wait[p]) begin
              r = e;
              express_waited[p] = 0;
            end else begin
              express_waited[p]++;
            end
          end else if (tx.valid[e+1] && tx.sop[e+1] && tx.start_ok[e+1] && !hold_request[p]) begin
            r = e + 1;
          end
          if (!(tx.valid[e] && tx.sop[e] && tx.start_ok[e])) begin
            express_waited[p] = 0;
          end
          if (r >= 0) begin
            check_start(p, r);
            active_class[p] = frames.exists(tx.meta[r].ingress_ts.ns) ?
                frames[tx.meta[r].ingress_ts.ns].tclass : 0;
            active_channel[p] = r;
            mac_ready[r] <= 1'b1;
          end
        end
        model_preempt[p].sending <= active_channel[p] == e + 1;
        model_preempt[p].whole   <= active_channel[p] == e + 1;
      end
    end
  end

  // host channel always ready
  initial mac_ready[2*NUM_PORTS] = 1'b1;

  // fill of the FIFOs of cells read before their frame started
  int unsigned defer_fill;

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_defer_fill
    always @(posedge clk) begin
      if (rst_n && 32'(dut.g_channel[r].u_channel.u_defer.count) > defer_fill) begin
        defer_fill = 32'(dut.g_channel[r].u_channel.u_defer.count);
      end
    end
  end

  // register access

  longint ack_time;

  task automatic reg_write(int p, int offset, logic [31:0] data);
    sched_bus.wr_valid = 1'b1;
    sched_bus.wr_addr  = 12'(p * 'h100 + offset);
    sched_bus.wr_data  = data;
    sched_bus.wr_strb  = 4'hF;
    @(negedge clk);
    sched_bus.wr_valid = 1'b0;
    if (!sched_bus.wr_ack) fail("register write not acknowledged in the next cycle");
    if (sched_bus.wr_err) fail($sformatf("register write to %03x refused", p * 'h100 + offset));
    ack_time = tau;
  endtask

  task automatic reg_read(int p, int offset, output logic [31:0] data);
    sched_bus.rd_valid = 1'b1;
    sched_bus.rd_addr  = 12'(p * 'h100 + offset);
    @(negedge clk);
    sched_bus.rd_valid = 1'b0;
    if (!sched_bus.rd_ack || sched_bus.rd_err) fail("register read failed");
    data = sched_bus.rd_data;
  endtask

  task automatic write_list(int p, list_c l);
    reg_write(p, ADMIN_BASE_NS, 32'(l.base % NS_PER_SEC));
    reg_write(p, ADMIN_BASE_SEC_LO, 32'(l.base / NS_PER_SEC));
    reg_write(p, ADMIN_BASE_SEC_HI, 32'((l.base / NS_PER_SEC) >> 32));
    reg_write(p, ADMIN_CYCLE_TIME, 32'(l.cycle_time));
    reg_write(p, ADMIN_CYCLE_EXT, 32'(l.cycle_ext));
    reg_write(p, ADMIN_LIST_LENGTH, 32'(l.states.size()));
    reg_write(p, GCL_INDEX, 0);
    for (int e = 0; e < l.states.size(); e++) begin
      reg_write(p, GCL_DATA0, 32'(l.states[e] | (l.op[e] << 8)));
      reg_write(p, GCL_DATA1, 32'(l.interval[e]));
    end
  endtask

  int unsigned swaps_seen;
  int unsigned extended_cycles;

  // cycles in which port 0 holds its states through a cycle extension
  always @(negedge clk) begin
    if (rst_n && dut.g_dest[0].g_used.u_dest.g_gates.u_gates.cycle_hold
        && dut.g_dest[0].g_used.u_dest.g_gates.u_gates.installed) begin
      extended_cycles++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_SWAP]) swaps_seen++;
    if (rst_n && irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_ERROR]) fail("gate error interrupt");
  end

  // installs a list at the swap time the reference predicts
  task automatic install(int p, list_c l);
    install_c in = new();
    write_list(p, l);
    reg_write(p, GATE_CTRL, 32'h3);
    gates_enabled[p] = 1'b1;
    in.list = l;
    in.start = first_start(l, ack_time + LEAD_NS);
    in.shift = 0;
    installs[p].push_back(in);
  endtask

  function automatic list_c new_list(longint base, longint cycle_time);
    list_c l = new();
    l.base = base;
    l.cycle_time = cycle_time;
    l.cycle_ext = 0;
    return l;
  endfunction

  function automatic void add_entry(list_c l, int unsigned states, int unsigned op,
                                    longint interval);
    l.states.push_back(states);
    l.op.push_back(op);
    l.interval.push_back(interval);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(longint t);
    while (tau < t) @(negedge clk);
  endtask

  task automatic drain_to(int left, int limit);
    int n = 0;
    while (frames.size() > left && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  task automatic drain(int limit);
    drain_to(0, limit);
  endtask

  // A set or offset of the time: the running list keeps its rhythm, then starts again at the
  // first cycle start 2,048 ns after the new time. A pending swap is placed again by the same
  // rule; when it comes no later than the replacement, the replacement is dropped.
  task automatic time_jump(longint amount);
    longint t_new;
    jump_amount  = amount;
    jump_request = 1'b1;
    @(negedge clk);
    t_new = tau;
    for (int p = 0; p < NUM_PORTS; p++) begin
      install_c swap_again = null;
      install_c again = null;
      for (int i = 0; i < installs[p].size(); i++) begin
        installs[p][i].start += amount;
        installs[p][i].shift += amount;
      end
      while (installs[p].size() > 0 && installs[p][$].start > t_new) begin
        install_c pending = installs[p].pop_back();
        if (!pending.replacement) begin
          swap_again = new();
          swap_again.list = pending.list;
          swap_again.start = first_start(pending.list, t_new + LEAD_NS);
          swap_again.shift = 0;
        end
      end
      if (installs[p].size() > 0) begin
        again = new();
        again.list = installs[p][$].list;
        again.start = first_start(again.list, t_new + LEAD_NS);
        again.shift = 0;
        again.replacement = 1'b1;
        if (swap_again == null || again.start < swap_again.start) installs[p].push_back(again);
      end
      if (swap_again != null) installs[p].push_back(swap_again);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    check_gates = 1'b0;
    wait_cycles(4);
    frames.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      installs[p].delete();
      gates_enabled[p] = 1'b0;
      ref_hold[p] = 1'b0;
      ref_key[p] = -1;
      for (int c = 0; c < NUM_CLASSES; c++) queued[p][c] = 0;
    end
    reset_memory();
    rst_n = 1'b1;
    while (!clear_done) @(negedge clk);
    check_gates = 1'b1;
  endtask

  // scenarios

  // four entries with hold and release, random traffic on all classes
  task automatic scenario_gates();
    list_c l = new_list(tau + 20_000, 10_000);
    add_entry(l, 'h81, OP_SET, 3_000);
    add_entry(l, 'h7E, OP_HOLD, 2_500);
    add_entry(l, 'h0F, OP_RELEASE, 1_999);
    add_entry(l, 'hF1, OP_SET, 2_501);
    install(0, l);
    repeat (600) begin
      enqueue(0, $urandom_range(7), $urandom_range(60, 1500));
      wait_cycles($urandom_range(0, 30));
    end
    drain(200_000);
    if (frames.size() != 0) fail($sformatf("gates: %0d frames left", frames.size()));
  endtask

  // a list with a cycle extension, a swap into its extension while a long frame of a class open
  // on both sides is on the wire, then a list with a base time in the past
  task automatic scenario_swap_mid_frame();
    list_c a = new_list(tau + 10_000, 8_000);
    list_c b;
    list_c c;
    longint swap_time;
    frame_c f;
    int unsigned seen = swaps_seen;
    a.cycle_ext = 3_000;
    add_entry(a, 'hFF, OP_SET, 6_000);
    add_entry(a, 'h81, OP_SET, 2_000);
    install(0, a);
    wait_until(installs[0][$].start + 100);
    b = new_list(installs[0][$].start + 4 * 8_000 + 1_500, 5_000);
    add_entry(b, 'hF0, OP_SET, 1_000);
    add_entry(b, 'h0F, OP_SET, 4_000);
    install(0, b);
    swap_time = installs[0][$].start;
    wait_until(swap_time - 300);
    enqueue(0, 7, 1500);
    f = frames[next_id];
    drain(10_000);
    if (!(f.start_time < swap_time && f.start_time + 488 > swap_time)) begin
      fail($sformatf("swap mid-frame: frame from %0d, swap at %0d", f.start_time, swap_time));
    end
    c = new_list(tau - 3 * 5_000, 5_000);
    add_entry(c, 'hF0, OP_SET, 1_000);
    add_entry(c, 'h0F, OP_SET, 4_000);
    install(0, c);
    repeat (50) begin
      enqueue(0, $urandom_range(7), $urandom_range(60, 1500));
      wait_cycles($urandom_range(0, 40));
    end
    drain(100_000);
    if (swaps_seen != seen + 3)
      fail($sformatf("swap mid-frame: %0d swap interrupts", swaps_seen - seen));
    if (extended_cycles == 0) fail("swap mid-frame: no cycle extension");
    $display("swap mid-frame: frame from %0d, swap at %0d, %0d cycles extended", f.start_time,
             swap_time, extended_cycles);
  endtask

  // R1: class 3 open in every entry, a new list closes it at the swap
  task automatic scenario_r1(bit preemptable);
    list_c  a = new_list(tau + 8_000, 4_000);
    list_c  b;
    longint swap_time;
    frame_c f;
    add_entry(a, 'hFF, OP_SET, 4_000);
    cfg.port[1].preemptable_classes = preemptable ? 8'h0F : 8'h00;
    install(1, a);
    wait_until(installs[1][$].start + 1_000);
    b = new_list(tau + 30_000, 4_000);
    add_entry(b, 'hF7, OP_SET, 1_000);
    add_entry(b, 'hFF, OP_SET, 3_000);
    install(1, b);
    swap_time = installs[1][$].start;
    wait_until(swap_time - 200);
    enqueue(1, 3, 1500);
    f = frames[next_id];
    drain(20_000);
    if (f.start_time < swap_time + 1_000) begin
      fail($sformatf("R1: class 3 frame started at %0d, swap at %0d", f.start_time, swap_time));
    end
    cfg.port[1].preemptable_classes = 8'h0F;
  endtask

  // A class 7 frame queued in each of the last cycles before a swap whose list closes class 7
  // in entry 0, on all four ports at once, one cycle apart. Each frame must end before the swap
  // or wait until class 7 opens again. The sweep runs once with no list before the swap (after a
  // reset) and once with a running list that keeps class 7 open.
  localparam int EDGE_LENGTH = 100;
  localparam int EDGE_FIRST = 48;
  localparam int EDGE_CYCLES = 64;
  localparam longint EDGE_CLOSED = 500;

  function automatic list_c edge_list(longint base, bit closing);
    list_c l = new_list(base, 2_000);
    if (closing) begin
      add_entry(l, 'h7F, OP_SET, EDGE_CLOSED);
      add_entry(l, 'hFF, OP_SET, 2_000 - EDGE_CLOSED);
    end else begin
      add_entry(l, 'hFF, OP_SET, 2_000);
    end
    return l;
  endfunction

  task automatic scenario_swap_edge(bit running);
    string name = running ? "swap edge from a running list" : "swap edge";
    int unsigned crossed = 0;
    int unsigned overruns = overrun_events;
    for (int first = 0; first < EDGE_CYCLES; first += NUM_PORTS) begin
      list_c closing;
      longint swap_time;
      frame_c sent[NUM_PORTS];
      if (running) begin
        list_c open_list = edge_list(tau + 2_600, 1'b0);
        for (int p = 0; p < NUM_PORTS; p++) install(p, open_list);
        wait_until(installs[NUM_PORTS-1][$].start + 100);
      end else begin
        do_reset();
      end
      closing = edge_list(tau + 2_600, 1'b1);
      for (int p = 0; p < NUM_PORTS; p++) install(p, closing);
      swap_time = installs[0][$].start;
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (installs[p][$].start != swap_time) fail("swap edge: ports swap at different times");
      end
      wait_until(swap_time - (longint'(EDGE_FIRST) - longint'(first)) * 256 / 100);
      for (int p = 0; p < NUM_PORTS; p++) begin
        enqueue(p, 7, EDGE_LENGTH);
        sent[p] = frames[next_id];
      end
      drain(4_000);
      wait_until(swap_time + EDGE_CLOSED);
      if (frames.size() != 0) fail($sformatf("%s: %0d frames left", name, frames.size()));
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint start_time = sent[p].start_time;
        longint end_time = start_time + longint'(start_duration(EDGE_LENGTH));
        if (start_time < swap_time + EDGE_CLOSED && end_time > swap_time) begin
          crossed++;
          fail($sformatf(
               "%s: class 7 frame queued %0d cycles before the swap at %0d ran from %0d to %0d",
               name,
               EDGE_FIRST - first - p,
               swap_time,
               start_time,
               end_time
               ));
        end
      end
    end
    if (overrun_events != overruns)
      fail($sformatf("%s: %0d overruns", name, overrun_events - overruns));
    $display("%s: %0d frames queued from %0d cycles before the swap, %0d into the closed gate",
             name, EDGE_CYCLES, EDGE_FIRST, crossed);
  endtask

  // S3: preemptable class 0 selected early, express traffic holds the wire past its close
  task automatic scenario_s3();
    list_c l = new_list(tau + 10_000, 10_000);
    longint close_time;
    frame_c f;
    int unsigned refusals = permit_refusals;
    add_entry(l, 'hFF, OP_SET, 2_000);
    add_entry(l, 'hFE, OP_SET, 8_000);
    install(2, l);
    wait_until(installs[2][$].start + 10_000);
    // class 0 closes 768 ns (300 cycles) after this point
    close_time = installs[2][$].start + 2 * 10_000 + 2_000;
    wait_until(close_time - 768);
    enqueue(2, 7, 250);
    enqueue(2, 0, 1500);
    f = frames[next_id];
    for (int i = 0; i < 7; i++) enqueue(2, 7, 250);
    drain(30_000);
    if (f.start_time < close_time + 8_000) begin
      fail($sformatf("S3: class 0 frame started at %0d, gate closed %0d", f.start_time, close_time
           ));
    end
    if (permit_refusals == refusals) fail("S3: the frame was never offered without a permit");
    $display("S3: class 0 frame started %0d ns after its gate closed, permit refused %0d cycles",
             f.start_time - close_time, permit_refusals - refusals);
  endtask

  // A frame whose class closes while it waits for the line goes back to its queue. The frames
  // of an open class of its MAC queued behind it start once the line is free and its permit has
  // fallen, and it leaves first of its class in the next window. With preemption the line is held
  // by express frames (review case S3), without it by a long frame of its own MAC.
  localparam int RETURN_START_LIMIT = 20;

  task automatic scenario_s3_return(bit preemption);
    list_c l = new_list(tau + 10_000, 10_000);
    longint close_time;
    longint fail_cycle = -1;
    longint free_cycle;
    frame_c ahead[$];
    frame_c held_frame;
    frame_c open_frames[$];
    frame_c later_frame;
    string name = preemption ? "S3 return" : "S3 return, no preemption";
    cfg.port[2].preemptable_classes = preemption ? 8'h0F : 8'h00;
    add_entry(l, 'hFF, OP_SET, 2_000);
    add_entry(l, 'hFE, OP_SET, 8_000);
    install(2, l);
    wait_until(installs[2][$].start + 10_000);
    close_time = installs[2][$].start + 2 * 10_000 + 2_000;
    wait_until(close_time - 768);
    if (preemption) begin
      enqueue(2, 7, 250);
      ahead.push_back(frames[next_id]);
      enqueue(2, 0, 1500);
      held_frame = frames[next_id];
      for (int i = 0; i < 7; i++) begin
        enqueue(2, 7, 250);
        ahead.push_back(frames[next_id]);
      end
    end else begin
      enqueue(2, 7, 1500);
      ahead.push_back(frames[next_id]);
      enqueue(2, 0, 1500);
      held_frame = frames[next_id];
    end
    for (int i = 0; i < 3; i++) begin
      enqueue(2, 1, 200);
      open_frames.push_back(frames[next_id]);
    end
    enqueue(2, 0, 100);
    later_frame = frames[next_id];
    while (frames.size() != 0 && tau < close_time + 20_000) begin
      @(negedge clk);
      if (fail_cycle < 0 && tau + longint'(start_duration(1500)) > close_time) fail_cycle = cycle;
    end
    drain(30_000);
    free_cycle = 0;
    foreach (ahead[i]) if (ahead[i].end_cycle > free_cycle) free_cycle = ahead[i].end_cycle;
    if (fail_cycle > free_cycle) free_cycle = fail_cycle;
    foreach (open_frames[i]) begin
      if (open_frames[i].start_cycle > held_frame.start_cycle) begin
        fail($sformatf("%s: class 1 frame %0d started at cycle %0d, after the held class 0 frame",
                       name, open_frames[i].id, open_frames[i].start_cycle));
      end
    end
    if (open_frames[0].start_cycle > free_cycle + longint'(RETURN_START_LIMIT)) begin
      fail($sformatf("%s: first class 1 frame started %0d cycles after the line was free (limit %0d)",
                     name, open_frames[0].start_cycle - free_cycle, RETURN_START_LIMIT));
    end
    if (held_frame.start_time < close_time + 8_000) begin
      fail($sformatf("%s: class 0 frame started at %0d, its gate closed at %0d", name,
                     held_frame.start_time, close_time));
    end
    if (later_frame.start_cycle < held_frame.start_cycle) begin
      fail($sformatf("%s: the class 0 frame behind it started first", name));
    end
    $display("%s: first class 1 frame %0d cycles after the line was free, class 0 frame %0d ns after its gate closed",
             name, open_frames[0].start_cycle - free_cycle, held_frame.start_time - close_time);
    cfg.port[2].preemptable_classes = 8'h0F;
  endtask

  // A 300 ns window of classes 5 and 2 in a cycle of 1,300 ns, with an idle line at every
  // opening. A class 5 frame of the largest length the guard band gives for the window starts
  // 7 cycles after the opening. A longer one, which fits the window by D(L) alone but not by the
  // permit 7 cycles later, is never picked there, so it is never offered without its permit and
  // the class 2 frame queued behind it starts 7 cycles after each opening.
  localparam longint WINDOW_NS = 300;
  localparam longint WINDOW_CYCLE_NS = 1_300;
  localparam int WINDOW_FITS = 852;
  localparam int WINDOW_LOOPS = 891;
  localparam int WINDOW_OPENINGS = 3;

  task automatic scenario_window();
    list_c l = new_list(tau + 10_000, WINDOW_CYCLE_NS);
    longint open_time;
    longint open_cycle;
    int unsigned refusals;
    frame_c fits_frame;
    frame_c long_frame;
    frame_c short_frame;
    cfg.port[1].preemptable_classes = 8'h00;
    add_entry(l, 'h24, OP_SET, WINDOW_NS);
    add_entry(l, 'h00, OP_SET, WINDOW_CYCLE_NS - WINDOW_NS);
    install(1, l);
    open_time = installs[1][$].start + WINDOW_CYCLE_NS;
    wait_until(open_time - 500);

    // the longest frame sized for the window
    enqueue(1, 5, WINDOW_FITS);
    fits_frame = frames[next_id];
    wait_until(open_time);
    open_cycle = cycle;
    wait_cycles(200);
    if (frames.exists(fits_frame.id) || fits_frame.start_cycle - open_cycle != OPEN_TO_START) begin
      fail($sformatf("window: %0d-byte frame not started %0d cycles after the opening",
                     WINDOW_FITS, OPEN_TO_START));
    end

    // a frame in the returned range, with a short frame of another class behind it
    refusals = permit_refusals;
    open_time += WINDOW_CYCLE_NS;
    wait_until(open_time - 500);
    enqueue(1, 5, WINDOW_LOOPS);
    long_frame = frames[next_id];
    for (int n = 0; n < WINDOW_OPENINGS; n++) begin
      enqueue(1, 2, 60);
      short_frame = frames[next_id];
      wait_until(open_time);
      open_cycle = cycle;
      wait_until(open_time + WINDOW_NS + 100);
      if (frames.exists(short_frame.id)
          || short_frame.start_cycle - open_cycle != OPEN_TO_START) begin
        fail($sformatf("window: opening %0d, class 2 frame not started %0d cycles after it", n,
                       OPEN_TO_START));
      end
      open_time += WINDOW_CYCLE_NS;
      wait_until(open_time - 500);
    end
    if (!frames.exists(long_frame.id)) fail("window: the long frame was sent in a short window");
    if (permit_refusals != refusals) begin
      fail($sformatf("window: %0d cycles of a sop offered without its permit",
                     permit_refusals - refusals));
    end
    $display("window: %0d bytes sent 7 cycles after the opening, %0d bytes held over %0d openings with %0d permit refusals",
             WINDOW_FITS, WINDOW_LOOPS, WINDOW_OPENINGS, permit_refusals - refusals);

    // the long frame leaves under a list that keeps every class open
    l = new_list(tau, WINDOW_CYCLE_NS);
    add_entry(l, 'hFF, OP_SET, WINDOW_CYCLE_NS);
    install(1, l);
    drain(10_000);
    if (frames.size() != 0) fail("window: frames left under an open list");
    cfg.port[1].preemptable_classes = 8'h0F;
  endtask

  // An express frame that waits at its MAC for the cut of a preemptable frame, 18 cycles at
  // ADD_FRAG_SIZE 0, in a 300 ns window of classes 6 and 5. While the port shows its preemptable
  // MAC sending, the class 6 frame sized for the window by S(L) alone is not picked there, so it
  // is never offered without its permit, and the class 5 frame sized for the window with the wait
  // starts after it. Once the preemptable MAC is idle the long frame starts 7 cycles after the
  // opening.
  localparam int PREEMPT_WAIT_CYCLES = 18;
  localparam int PREEMPT_WAIT_NS = 47;
  localparam int WAIT_FITS = 696;

  function automatic int unsigned select_duration(int unsigned length);
    return ((length + 22) * 82 + 255) / 256 + 18;
  endfunction

  task automatic scenario_preempt_wait();
    list_c l = new_list(tau + 10_000, WINDOW_CYCLE_NS);
    longint open_time;
    longint open_cycle;
    int unsigned refusals;
    longint wait_offset;
    frame_c long_frame;
    frame_c wait_frame;
    forced_preempt[3] = '{
        active: 1'b1,
        add_frag_size: 2'd0,
        sending: 1'b1,
        whole: 1'b0,
        hold: 1'b0
    };
    preempt_forced[3] = 1'b1;
    express_wait[3] = PREEMPT_WAIT_CYCLES;
    add_entry(l, 'h60, OP_SET, WINDOW_NS);
    add_entry(l, 'h00, OP_SET, WINDOW_CYCLE_NS - WINDOW_NS);
    install(3, l);
    open_time = installs[3][$].start + WINDOW_CYCLE_NS;
    wait_until(open_time - 500);
    refusals = permit_refusals;
    enqueue(3, 6, WINDOW_FITS);
    long_frame = frames[next_id];
    enqueue(3, 5, WAIT_FITS);
    wait_frame = frames[next_id];

    // the preemptable MAC holds the line at two openings
    wait_until(open_time);
    open_cycle = cycle;
    wait_until(open_time + WINDOW_NS + 100);
    wait_offset = wait_frame.start_cycle - open_cycle;
    if (frames.exists(wait_frame.id)) begin
      fail($sformatf("preempt wait: %0d-byte frame not sent in its window", WAIT_FITS));
    end else if (wait_offset != OPEN_TO_START + 1 + PREEMPT_WAIT_CYCLES) begin
      fail($sformatf("preempt wait: %0d-byte frame started %0d cycles after the opening, expected %0d",
                     WAIT_FITS, wait_offset, OPEN_TO_START + 1 + PREEMPT_WAIT_CYCLES));
    end
    open_time += WINDOW_CYCLE_NS;
    wait_until(open_time + WINDOW_NS + 100);
    if (!frames.exists(long_frame.id)) begin
      fail($sformatf("preempt wait: %0d-byte frame sent while the preemptable MAC held the line",
                     WINDOW_FITS));
    end
    if (permit_refusals != refusals) begin
      fail($sformatf("preempt wait: %0d cycles of a sop offered without its permit",
                     permit_refusals - refusals));
    end

    // the preemptable MAC idle
    forced_preempt[3].sending = 1'b0;
    express_wait[3] = 0;
    open_time += WINDOW_CYCLE_NS;
    wait_until(open_time);
    open_cycle = cycle;
    wait_cycles(200);
    if (frames.exists(long_frame.id) || long_frame.start_cycle - open_cycle != OPEN_TO_START) begin
      fail($sformatf("preempt wait: %0d-byte frame not started %0d cycles after the opening",
                     WINDOW_FITS, OPEN_TO_START));
    end
    $display("preempt wait: %0d bytes started %0d cycles after the opening behind a cut, %0d bytes held, %0d permit refusals",
             WAIT_FITS, wait_offset, WINDOW_FITS, permit_refusals - refusals);

    // lengths across the boundary: picked in the cycle after the opening exactly when
    // S(L) + P <= G - t there, and otherwise not in the window
    forced_preempt[3].sending = 1'b1;
    express_wait[3] = PREEMPT_WAIT_CYCLES;
    for (int length = WAIT_FITS; length <= WAIT_FITS + 12; length += 2) begin
      frame_c boundary_frame;
      longint pick_time;
      bit fits_wait;
      open_time += WINDOW_CYCLE_NS;
      wait_until(open_time - 500);
      enqueue(3, 6, length);
      boundary_frame = frames[next_id];
      wait_until(open_time);
      open_cycle = cycle;
      wait_cycles(1);
      pick_time = tau;
      fits_wait = longint'(select_duration(length)) + PREEMPT_WAIT_NS
          <= open_time + WINDOW_NS - pick_time;
      wait_until(open_time + WINDOW_NS + 100);
      if (fits_wait && (frames.exists(boundary_frame.id) || boundary_frame.start_cycle - open_cycle
          != OPEN_TO_START + 1 + PREEMPT_WAIT_CYCLES)) begin
        fail($sformatf("preempt wait: %0d-byte frame fits %0d ns after the opening but did not start %0d cycles after it",
                       length, pick_time - open_time, OPEN_TO_START + 1 + PREEMPT_WAIT_CYCLES));
      end
      if (!fits_wait && !frames.exists(boundary_frame.id)) begin
        fail($sformatf("preempt wait: %0d-byte frame does not fit %0d ns after the opening but was sent",
                       length, pick_time - open_time));
      end
      if (frames.exists(boundary_frame.id)) begin
        forced_preempt[3].sending = 1'b0;
        express_wait[3] = 0;
        open_time += WINDOW_CYCLE_NS;
        wait_until(open_time + WINDOW_NS + 100);
        if (frames.exists(boundary_frame.id)) fail("preempt wait: frame not sent on an idle line");
        forced_preempt[3].sending = 1'b1;
        express_wait[3] = PREEMPT_WAIT_CYCLES;
      end
    end
    express_wait[3] = 0;
    if (permit_refusals != refusals) begin
      fail($sformatf("preempt wait: %0d cycles of a sop offered without its permit at the boundary",
                     permit_refusals - refusals));
    end

    preempt_forced[3] = 1'b0;
    l = new_list(tau, WINDOW_CYCLE_NS);
    add_entry(l, 'hFF, OP_SET, WINDOW_CYCLE_NS);
    install(3, l);
    wait_until(installs[3][$].start);
    drain(10_000);
    if (frames.size() != 0) fail("preempt wait: frames left under an open list");
  endtask

  // S2: offsets of -37 s and +37 s keep the rhythm, then the list starts again on the new time
  task automatic scenario_s2();
    list_c l = new_list(tau + 10_000, 3_000);
    add_entry(l, 'h0F, OP_SET, 1_000);
    add_entry(l, 'hF0, OP_SET, 2_000);
    install(3, l);
    wait_until(installs[3][$].start + 5_000);
    fork
      repeat (80) begin
        enqueue(3, $urandom_range(7), $urandom_range(60, 300));
        wait_cycles($urandom_range(0, 20));
      end
    join_none
    time_jump(-37 * NS_PER_SEC + 123);
    wait_cycles(3_000);
    time_jump(37 * NS_PER_SEC + 4_567);
    wait_cycles(3_000);
    wait fork;
    drain(30_000);
  endtask

  // S2 with a swap pending: every offset places the running list again, and the pending swap on
  // the new time, first with the swap far behind the replacement, then with a base time in the
  // past whose swap can come ahead of the replacement and drop it
  task automatic scenario_s2_pending();
    list_c running = new_list(tau + 10_000, 3_000);
    list_c later = new_list(tau + 45_000, 2_200);
    list_c past;
    int unsigned seen = swaps_seen;
    add_entry(running, 'h0F, OP_SET, 1_000);
    add_entry(running, 'hF0, OP_SET, 2_000);
    add_entry(later, 'h3C, OP_SET, 700);
    add_entry(later, 'hC3, OP_HOLD, 1_000);
    add_entry(later, 'h5A, OP_RELEASE, 500);
    install(2, running);
    wait_until(installs[2][$].start + 5_000);
    install(2, later);
    fork
      repeat (120) begin
        enqueue(2, $urandom_range(7), $urandom_range(60, 300));
        wait_cycles($urandom_range(0, 20));
      end
    join_none
    time_jump(-37 * NS_PER_SEC + 123);
    wait_cycles(3_000);
    time_jump(37 * NS_PER_SEC + 4_567);
    wait_until(installs[2][$].start + 6_000);
    past = new_list(tau - 40 * NS_PER_SEC - 777, 1_100);
    add_entry(past, 'hE1, OP_SET, 600);
    add_entry(past, 'h1E, OP_SET, 500);
    install(2, past);
    time_jump(-37 * NS_PER_SEC - 2_222);
    wait_cycles(2_000);
    install(2, running);
    time_jump(37 * NS_PER_SEC + 999);
    wait fork;
    drain(60_000);
    if (frames.size() != 0) fail($sformatf("S2 with a swap pending: %0d frames left", frames.size()));
    $display("S2 with a swap pending: %0d swaps", swaps_seen - seen);
  endtask

  // admin entries as stored: cleared after reset, as written before and after a swap, and with
  // only the changed entries written for the next swap
  task automatic write_entry(int p, int index, int unsigned states, int unsigned op,
                             longint interval);
    reg_write(p, GCL_INDEX, index);
    reg_write(p, GCL_DATA0, 32'(states | (op << 8)));
    reg_write(p, GCL_DATA1, 32'(interval));
  endtask

  task automatic check_admin(int p, list_c l, string when);
    logic [31:0] value;
    for (int e = l.states.size() - 1; e >= 0; e--) begin
      reg_write(p, GCL_INDEX, e);
      reg_read(p, GCL_DATA0, value);
      if (value != 32'(l.states[e] | (l.op[e] << 8))) begin
        fail($sformatf("admin read %s: port %0d entry %0d GCL_DATA0 %03x, expected %03x", when, p,
                       e, value, l.states[e] | (l.op[e] << 8)));
      end
      reg_read(p, GCL_DATA1, value);
      if (value != 32'(l.interval[e] < 32 ? 32 : l.interval[e])) begin
        fail($sformatf("admin read %s: port %0d entry %0d GCL_DATA1 %0d, expected %0d", when, p, e,
                       value, l.interval[e]));
      end
    end
  endtask

  task automatic check_cleared();
    list_c cleared = new_list(0, 1_024);
    for (int e = 0; e < GCL_DEPTH; e++) add_entry(cleared, 0, OP_SET, 32);
    for (int p = 0; p < NUM_PORTS; p++) check_admin(p, cleared, "after reset");
  endtask

  task automatic scenario_admin_read();
    list_c first = new_list(tau + 12_000, 4_000);
    list_c second;
    logic [31:0] value;
    add_entry(first, 'h81, OP_SET, 1_000);
    add_entry(first, 'h42, OP_HOLD, 900);
    add_entry(first, 'h24, OP_RELEASE, 1_100);
    add_entry(first, 'h18, OP_SET, 1_000);
    install(3, first);
    check_admin(3, first, "with a swap pending");
    wait_until(installs[3][$].start + 1_000);
    check_admin(3, first, "after the swap");

    // the window moves with GCL_INDEX after a write of GCL_DATA1
    reg_write(3, GCL_INDEX, 1);
    reg_write(3, GCL_DATA0, 32'h1C3);
    reg_write(3, GCL_DATA1, 5);
    reg_read(3, GCL_DATA0, value);
    if (value != 32'(first.states[2] | (first.op[2] << 8))) begin
      fail($sformatf("admin read: GCL_DATA0 %03x after a write of entry 1", value));
    end

    // a second list that differs from the first in entries 1 and 2 only
    second = new_list(tau + 20_000, 4_000);
    for (int e = 0; e < first.states.size(); e++) begin
      add_entry(second, first.states[e], first.op[e], first.interval[e]);
    end
    second.states[1] = 'hC3;
    second.op[1] = OP_HOLD;
    second.interval[1] = 32;
    second.states[2] = 'h3C;
    second.op[2] = OP_RELEASE;
    second.interval[2] = 1_968;
    write_entry(3, 2, second.states[2], second.op[2], second.interval[2]);
    check_admin(3, second, "after two entries written");
    reg_write(3, ADMIN_BASE_NS, 32'(second.base % NS_PER_SEC));
    reg_write(3, ADMIN_BASE_SEC_LO, 32'(second.base / NS_PER_SEC));
    reg_write(3, ADMIN_BASE_SEC_HI, 32'((second.base / NS_PER_SEC) >> 32));
    begin
      install_c in = new();
      reg_write(3, GATE_CTRL, 32'h3);
      in.list  = second;
      in.start = first_start(second, ack_time + LEAD_NS);
      in.shift = 0;
      installs[3].push_back(in);
    end
    wait_until(installs[3][$].start + 9_000);
    check_admin(3, second, "after the second swap");
    // classes 2 to 5, which the second list opens for 1,968 ns a cycle
    repeat (60) begin
      enqueue(3, $urandom_range(2, 5), $urandom_range(60, 400));
      wait_cycles($urandom_range(0, 20));
    end
    drain(30_000);
    if (frames.size() != 0) fail($sformatf("admin read: %0d frames left", frames.size()));
    $display("admin read: entries read back before and after two swaps");
  endtask

  // hold and release, a gate that never opens, lists of one entry and of GCL_DEPTH entries
  task automatic scenario_lists();
    list_c one = new_list(tau + 5_000, 2_000);
    list_c full = new_list(tau + 5_000, 64 * GCL_DEPTH + 1_000);
    add_entry(one, 'hEF, OP_SET, 2_000);
    install(1, one);
    for (int e = 0; e < GCL_DEPTH; e++) begin
      int extra = 8 * (e % 5);
      add_entry(full, (e % 2 == 0) ? 'hEF : 'h6F, e % 3, 64'(32 + extra));
    end
    install(0, full);
    repeat (200) begin
      int p = $urandom_range(1);
      int c = $urandom_range(6);
      if (c == 4) c = 3;
      enqueue(p, c, $urandom_range(60, 200));
      wait_cycles($urandom_range(0, 10));
    end
    wait_until(installs[0][$].start);
    wait_until(installs[1][$].start);
    enqueue(0, 4, 64);
    enqueue(1, 4, 64);
    wait_cycles(20_000);
    if (queued[0][4] != 1 || queued[1][4] != 1) begin
      fail($sformatf(
           "class 4 through a gate that never opens: %0d and %0d queued, %0d frames left",
           queued[0][4],
           queued[1][4],
           frames.size()
           ));
    end
    // the class-4 frames stay queued for the reset that follows
    drain_to(2, 50_000);
    if (frames.size() != 2) begin
      foreach (frames[id]) begin
        $display("lists: frame %0d port %0d class %0d of %0d bytes left, close %0d%s", id,
                 frames[id].port, frames[id].tclass, frames[id].length,
                 gate_close[frames[id].port][frames[id].tclass].left,
                 gate_close[frames[id].port][frames[id].tclass].infinite ? " (never)" : "");
      end
      fail($sformatf("lists: %0d frames left", frames.size()));
    end
  endtask

  // open time to the start of the first frame of the class, transmitter idle
  task automatic scenario_open_latency();
    list_c  l = new_list(tau + 5_000, 4_000);
    longint open_time;
    longint open_cycle;
    frame_c f;
    add_entry(l, 'hDF, OP_SET, 2_000);
    add_entry(l, 'hFF, OP_SET, 2_000);
    install(3, l);
    open_time = installs[3][$].start + 2_000;
    wait_until(open_time - 1_000);
    enqueue(3, 5, 100);
    f = frames[next_id];
    while (tau < open_time) @(negedge clk);
    open_cycle = cycle;
    drain(2_000);
    if (f.start_cycle - open_cycle != longint'(OPEN_TO_START)) begin
      fail($sformatf(
           "open to start %0d cycles, expected %0d", f.start_cycle - open_cycle, OPEN_TO_START));
    end
    $display("open to start: %0d cycles", f.start_cycle - open_cycle);
  endtask

  // credit of the shaped class against the standard's hiCredit and loCredit, with 16 cycles of
  // idle slope for the hand-over from selection to the first beat
  localparam int CBS_CLASS = 2;

  bit  check_credit;
  real credit_high    [NUM_PORTS];
  real credit_low     [NUM_PORTS];
  real credit_max_seen[NUM_PORTS];
  real credit_min_seen[NUM_PORTS];

  function automatic real credit_of(int p);
    case (p)
      1: return real'(dut.g_dest[1].g_used.u_dest.g_gates.class_credit[CBS_CLASS]) / 65536.0;
      default: return real'(dut.g_dest[2].g_used.u_dest.g_gates.class_credit[CBS_CLASS]) / 65536.0;
    endcase
  endfunction

  always @(negedge clk) begin
    if (rst_n && check_credit) begin
      for (int p = 1; p <= 2; p++) begin
        automatic real value = credit_of(p);
        if (value > credit_max_seen[p]) credit_max_seen[p] = value;
        if (value < credit_min_seen[p]) credit_min_seen[p] = value;
        if (value > credit_high[p] || value < credit_low[p]) begin
          fail($sformatf(
               "port %0d credit %.1f bits outside %.1f to %.1f",
               p,
               value,
               credit_low[p],
               credit_high[p]
               ));
        end
      end
    end
  end

  // a shaped class under overload on ports 1 and 2 at once, each with an unshaped higher class
  // now and then: realized rate against the idle slope
  task automatic scenario_cbs(int unsigned slope_1, int unsigned length_1, int unsigned slope_2,
                              int unsigned length_2);
    int unsigned idle_slope[NUM_PORTS];
    int unsigned length[NUM_PORTS];
    logic [31:0] credit_start[NUM_PORTS];
    logic [31:0] credit_end[NUM_PORTS];
    longint bits_start[NUM_PORTS];
    longint bits_end[NUM_PORTS];
    idle_slope[1] = slope_1;
    idle_slope[2] = slope_2;
    length[1] = length_1;
    length[2] = length_2;
    for (int p = 1; p <= 2; p++) begin
      real slope = real'(idle_slope[p]) / 65536.0;
      reg_write(p, GATE_CTRL, 0);
      gates_enabled[p] = 1'b0;
      reg_write(p, HI_CREDIT + 4 * CBS_CLASS, 32'd100_000);
      reg_write(p, LO_CREDIT + 4 * CBS_CLASS, 32'd100_000);
      reg_write(p, IDLE_SLOPE + 4 * CBS_CLASS, 32'h8000_0000 | idle_slope[p]);
      credit_high[p] = real'((1500 + 24) * 8 + MAC_GAP * 64) * slope / 64.0 + 16.0 * slope;
      credit_low[p] = -real'((length[p] + 24) * 8) * (1.0 - slope / 64.0) - 16.0 * slope;
      credit_max_seen[p] = 0.0;
      credit_min_seen[p] = 0.0;
    end
    fork
      forever begin
        if (queued[1][CBS_CLASS] < 8) enqueue(1, CBS_CLASS, length[1]);
        else if (queued[2][CBS_CLASS] < 8) enqueue(2, CBS_CLASS, length[2]);
        else @(negedge clk);
      end
      forever begin
        wait_cycles(3_000);
        enqueue(1, 6, 1500);
        enqueue(2, 6, 1500);
      end
    join_none
    wait_cycles(20_000);
    check_credit = 1'b1;
    // the two credit reads of a port sit the same number of cycles apart
    reg_read(1, CREDIT + 4 * CBS_CLASS, credit_start[1]);
    bits_start[1] = class_bits[1][CBS_CLASS];
    reg_read(2, CREDIT + 4 * CBS_CLASS, credit_start[2]);
    bits_start[2] = class_bits[2][CBS_CLASS];
    wait_cycles(CBS_WINDOW - 1);
    reg_read(1, CREDIT + 4 * CBS_CLASS, credit_end[1]);
    bits_end[1] = class_bits[1][CBS_CLASS];
    reg_read(2, CREDIT + 4 * CBS_CLASS, credit_end[2]);
    bits_end[2] = class_bits[2][CBS_CLASS];
    disable fork;
    check_credit = 1'b0;
    for (int p = 1; p <= 2; p++) begin
      real realized = real'(bits_end[p] - bits_start[p])
          + real'(signed'(credit_end[p]) - signed'(credit_start[p]));
      real expected = real'(idle_slope[p]) / 65536.0 * real'(CBS_WINDOW + 1);
      $display("cbs port %0d: credit from %.1f to %.1f bits, bounds %.1f to %.1f", p,
               credit_min_seen[p], credit_max_seen[p], credit_low[p], credit_high[p]);
      $display("cbs port %0d: idle slope %0d, realized %.1f bits, expected %.1f, error %.4f%%", p,
               idle_slope[p], realized, expected, 100.0 * (realized - expected) / expected);
      if (realized > expected * (1.0 + CBS_TOLERANCE)
          || realized < expected * (1.0 - CBS_TOLERANCE)) begin
        fail("cbs realized rate outside the tolerance");
      end
    end
    drain(200_000);
    reg_write(1, IDLE_SLOPE + 4 * CBS_CLASS, 32'h0);
    reg_write(2, IDLE_SLOPE + 4 * CBS_CLASS, 32'h0);
  endtask

  // shaper and gates together with strict priority
  task automatic scenario_mixed();
    list_c l = new_list(tau + 5_000, 20_000);
    add_entry(l, 'hFF, OP_SET, 12_000);
    add_entry(l, 'h3C, OP_SET, 8_000);
    reg_write(0, IDLE_SLOPE + 4 * 3, 32'h8000_0000 | 32'd400_000);
    install(0, l);
    repeat (400) begin
      enqueue(0, $urandom_range(7), $urandom_range(60, 1000));
      wait_cycles($urandom_range(0, 15));
    end
    drain(300_000);
    if (frames.size() != 0) fail($sformatf("mixed: %0d frames left", frames.size()));
    reg_write(0, IDLE_SLOPE + 4 * 3, 32'h0);
  endtask

  // reset in mid-traffic, then traffic passes with every gate open
  task automatic scenario_reset();
    repeat (40) enqueue(0, $urandom_range(7), $urandom_range(60, 1500));
    do_reset();
    repeat (40) enqueue(0, $urandom_range(7), $urandom_range(60, 1500));
    drain(100_000);
    if (frames.size() != 0) fail("reset: frames left");
  endtask

  initial begin
    cfg = '0;
    for (int q = 0; q < MAX_DEST; q++) begin
      cfg.port[q].tx_enable = 1'b1;
      cfg.port[q].preemptable_classes = 8'h0F;
    end
    link_fault = '0;
    enq.valid = 1'b0;
    enq.dest = '0;
    sched_bus.wr_valid = 1'b0;
    sched_bus.rd_valid = 1'b0;
    tau = 64'd1_700_000_000 * NS_PER_SEC;
    jump_request = 1'b0;
    frac = '0;
    step = 9'd2;
    check_starts = 1'b1;
    check_credit = 1'b0;
    do_reset();
    check_cleared();

    // +return_only runs only the start permit cases in which a frame that cannot start goes back to
    // its queue
    if ($test$plusargs("return_only")) begin
      scenario_s3_return(1'b1);
      scenario_s3_return(1'b0);
      $display("deferred count FIFO fill at most %0d of 16", defer_fill);
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("PASS");
      $finish;
    end

    scenario_open_latency();
    scenario_gates();
    scenario_swap_mid_frame();
    scenario_r1(1'b1);
    scenario_r1(1'b0);
    scenario_s3();
    scenario_window();
    scenario_preempt_wait();
    scenario_s2();
    scenario_s2_pending();
    scenario_admin_read();
    scenario_lists();
    scenario_swap_edge(1'b0);
    scenario_swap_edge(1'b1);
    scenario_reset();
    scenario_mixed();
    scenario_cbs(32'd1_310_720, 1000, 32'd26_214, 400);

    if (overrun_events != 0) fail($sformatf("%0d transmission overruns", overrun_events));
    $display(
        "gate checks %0d, gate changes %0d, frame starts checked %0d, frames sent %0d, permits refused %0d cycles",
        gate_checks, gate_changes, start_checks, sent_frames, permit_refusals);
    $display("deferred count FIFO fill at most %0d of 16", defer_fill);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
