module tb_nt_stream_gate #(
    parameter int GCL_DEPTH = 64,
    parameter int METER_COUNT = 1024
);

  import nt_pkg::*;
  import nt_classify_pkg::*;
  import stream_gate_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  // time in units of 10 ps, 2.56 ns a cycle, from 1,000 s
  localparam longint UNITS_PER_CYCLE = 256;
  localparam longint UNITS_PER_NS = 100;
  localparam longint START_NS = 64'd1000 * NS_PER_SEC;
  localparam int ENTRY_NS = 82;
  localparam int S2_ENTRIES = 16;
  localparam longint S2_ENTRY_NS = 8_000;
  localparam longint S2_CYCLE_NS = 1_000_000;
  localparam longint PLACE_BOUND_CYCLES = 6_400;
  localparam longint PLACE_LEAD = 1_024 + 84 * GCL_DEPTH;
  localparam longint PIPE_IN = 7;
  localparam longint REQUEST_CYCLES = longint'(RX_REQ_LATENCY);

  typedef struct {
    bit          bypass;
    bit          discarded;
    bit          hit;
    int unsigned filter;
    int unsigned port;
    int unsigned length;
    longint      last_byte_cycle;
    bit          red;
  } tb_frame_t;

  logic clk;
  logic rst_n;
  nt_time_if time_now ();
  nt_reg_bus_if bus ();
  maint_op_t op;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic in_valid;
  pipe_rec_t in_rec;
  logic out_valid;
  pipe_rec_t out_rec;
  logic meter_early_valid;
  logic [METER_W-1:0] meter_early_index;
  logic late_valid;
  pipe_rec_t late_rec;
  family_ev_t filter_ev;
  logic irq_swap;
  logic irq_error;
  logic clear_done;

  nt_filter_gate #(
      .METER_COUNT(METER_COUNT),
      .GCL_DEPTH  (GCL_DEPTH)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bus              (bus.device),
      .time_in          (time_now.sink),
      .op               (op),
      .maint_slot       (op.kind != MAINT_NONE),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .in_valid         (in_valid),
      .in_rec           (in_rec),
      .out_valid        (out_valid),
      .out_rec          (out_rec),
      .meter_early_valid(meter_early_valid),
      .meter_early_index(meter_early_index),
      .late_valid       (late_valid),
      .late_rec         (late_rec),
      .filter_ev        (filter_ev),
      .irq_swap         (irq_swap),
      .irq_error        (irq_error),
      .clear_done       (clear_done)
  );

  nt_filter_gate_bind binds ();
  nt_reg_bus_bind reg_bus_binds ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  stream_gate_ref model;
  int unsigned errors;
  longint cycle;
  longint units;
  longint jump_at;
  longint jump_units;
  longint time_log[longint];
  tb_frame_t planned[longint];
  bit command_cycle[longint];
  ref_verdict_t expect_out[longint];
  ref_verdict_t expect_event[longint];
  int expect_early[longint];
  tb_frame_t expect_frame[longint];
  int unsigned frames_checked;
  int unsigned gate_checks;
  int unsigned events_checked;
  int unsigned swaps_seen;
  int unsigned errors_seen;
  bit [7:0][31:0] last_data;
  tbl_status_e last_status;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic ptp_time_t to_ptp(longint ns);
    ptp_time_t value;
    value.sec = 48'(ns / NS_PER_SEC);
    value.ns = 32'(ns % NS_PER_SEC);
    return value;
  endfunction

  // cycle count and time, as the pipeline's arbiter and the time base keep them
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      units <= START_NS * UNITS_PER_NS;
      time_now.jump <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (cycle + 1 == jump_at) begin
        units <= jump_units;
        time_now.jump <= 1'b1;
      end else begin
        units <= units + UNITS_PER_CYCLE;
        time_now.jump <= 1'b0;
      end
    end
  end

  assign time_now.now = to_ptp(units / UNITS_PER_NS);

  function automatic longint now_ns();
    return units / UNITS_PER_NS;
  endfunction

  // first cycle, from now on and without a time change, whose time is at or after t
  function automatic longint cycle_of(longint t);
    longint gap = t * UNITS_PER_NS - units;
    if (gap <= 0) return cycle;
    return cycle + (gap + UNITS_PER_CYCLE - 1) / UNITS_PER_CYCLE;
  endfunction

  // frames enter at cycle 7 of their slot
  always @(posedge clk) begin
    tb_frame_t f;
    pipe_rec_t rec;
    if (!rst_n) begin
      in_valid <= 1'b0;
      late_valid <= 1'b0;
    end else begin
      in_valid <= planned.exists(cycle + 1);
      rec = '0;
      if (planned.exists(cycle + 1)) begin
        f = planned[cycle+1];
        rec.port = PORT_W'(f.port);
        rec.length = LEN_W'(f.length);
        rec.arrival = ARRIVAL_W'(f.last_byte_cycle + REQUEST_CYCLES);
        rec.stream_bypass = f.bypass;
        rec.stream_hit = f.hit && !f.bypass;
        rec.stream.filter = FILTER_W'(f.filter);
        rec.discard = f.discarded;
        rec.drop_reason = f.discarded ? DROP_VLAN : DROP_NONE;
        rec.color = COLOR_GREEN;
      end
      in_rec <= rec;
      // cycle 13 of a frame whose output was in cycle 10
      late_valid <= expect_frame.exists(cycle + 1 - 3);
      late_rec <= '0;
      if (expect_frame.exists(cycle + 1 - 3)) begin
        late_rec.color <= expect_frame[cycle+1-3].red ? COLOR_RED : COLOR_GREEN;
      end
    end
  end

  // reference and checks, in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      time_log[cycle] = now_ns();
      if (in_valid) begin
        automatic tb_frame_t f = planned[cycle];
        expect_frame[cycle+3] = f;
        expect_early[cycle+1] = (f.hit && !f.bypass && !f.discarded &&
                                 model.filters[f.filter].meter_enable) ?
            int'(model.filters[f.filter].meter) : -1;
        expect_out[cycle+3] = model.frame(f.bypass, f.discarded, f.hit, f.filter, f.port,
                                          f.length, time_log[f.last_byte_cycle], f.red);
        expect_event[cycle+7] = expect_out[cycle+3];
        planned.delete(cycle);
      end
      check_outputs();
    end
  end

  task automatic check_outputs();
    ref_verdict_t v;
    tb_frame_t f;
    // the meter of a checked frame, in cycle 8, before its drop is known
    if (expect_early.exists(cycle)) begin
      if (meter_early_valid != (expect_early[cycle] >= 0) ||
          (meter_early_valid && meter_early_index != METER_W'(expect_early[cycle])))
        fail($sformatf("early meter %0d/%0d, expected %0d", meter_early_valid, meter_early_index,
                       expect_early[cycle]));
      expect_early.delete(cycle);
    end else if (meter_early_valid) begin
      fail("early meter without a frame");
    end
    if (out_valid != expect_out.exists(cycle)) fail("output without a frame, or a frame lost");
    if (out_valid && expect_out.exists(cycle)) begin
      v = expect_out[cycle];
      f = expect_frame[cycle];
      frames_checked++;
      if (v.inc[1] || v.inc[2]) gate_checks++;
      if (out_rec.discard != (v.discard || f.discarded))
        fail($sformatf("filter %0d: discard %0d, expected %0d", f.filter, out_rec.discard,
                       v.discard));
      if (v.discard && out_rec.drop_reason != drop_e'(v.reason))
        fail($sformatf("filter %0d: reason %0d, expected %0d", f.filter, out_rec.drop_reason,
                       v.reason));
      if (!v.discard && out_rec.drop_reason != (f.discarded ? DROP_VLAN : DROP_NONE))
        fail("reason of a passed frame changed");
      if (out_rec.ipv_valid != v.ipv_valid || (v.ipv_valid && out_rec.ipv != v.ipv))
        fail($sformatf("filter %0d: ipv %0d/%0d, expected %0d/%0d", f.filter,
                       out_rec.ipv_valid, out_rec.ipv, v.ipv_valid, v.ipv));
      if (out_rec.meter_valid != v.meter_valid ||
          (v.meter_valid && out_rec.meter != METER_W'(v.meter)))
        fail($sformatf("filter %0d: meter %0d/%0d", f.filter, out_rec.meter_valid,
                       out_rec.meter));
      expect_out.delete(cycle);
    end
    if (!expect_event.exists(cycle) && filter_ev.valid) fail("counter event without a frame");
    if (expect_event.exists(cycle)) begin
      v = expect_event[cycle];
      expect_event.delete(cycle);
      if (filter_ev.valid != v.counted ||
          (v.counted && (filter_ev.index != FAMILY_INDEX_W'(v.filter) ||
                         filter_ev.inc != v.inc)))
        fail($sformatf("filter %0d: counter event %0d %b, expected %0d %b", v.filter,
                       filter_ev.valid, filter_ev.inc, v.counted, v.inc));
      if (v.counted) events_checked++;
    end
    if (irq_swap) swaps_seen++;
    if (irq_error) errors_seen++;
  endtask

  // the reference keeps the verdict until the counter event is checked
  always @(negedge clk) begin
    if (rst_n && expect_frame.exists(cycle - 8)) begin
      expect_frame.delete(cycle - 8);
    end
  end

  // frame planning: the slot of a frame ending in cycle `last` waits `wait_cycles` for the pick
  task automatic plan(tb_frame_t f, longint last, int wait_cycles);
    longint slot;
    f.last_byte_cycle = last;
    for (int w = wait_cycles; w <= 32; w++) begin
      slot = last + REQUEST_CYCLES + longint'(w) + PIPE_IN;
      if (slot > cycle + 1 && !planned.exists(slot) && !command_cycle.exists(slot - PIPE_IN)) begin
        planned[slot] = f;
        return;
      end
    end
    fail($sformatf("no free slot for a frame ending in cycle %0d", last));
  endtask

  function automatic tb_frame_t hit_frame(int filter, int length = 100);
    tb_frame_t f = '{default: 0};
    f.hit = 1;
    f.filter = filter;
    f.port = filter % 8;
    f.length = length;
    return f;
  endfunction

  task automatic drain();
    while (planned.size() != 0 || expect_out.size() != 0 || expect_event.size() != 0) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
  endtask

  // table commands take a maintenance slot whose cycle 7 carries no frame
  task automatic command(tbl_id_e table_id, tbl_op_e operation, int index, bit [7:0][31:0] data);
    int waited = 0;
    @(posedge clk);
    while (planned.exists(cycle + 1 + PIPE_IN)) @(posedge clk);
    command_cycle[cycle+1] = 1;
    op <= '0;
    op.kind <= MAINT_UNIT_CMD;
    op.table_id <= table_id;
    op.op <= operation;
    op.index <= 16'(index);
    op.data <= data;
    @(posedge clk);
    op <= '0;
    while (!rsp_valid) begin
      @(negedge clk);
      if (rsp_valid) break;
      waited++;
      if (waited > 2000) begin
        fail("command not answered");
        break;
      end
    end
    last_status = rsp.status;
    last_data = rsp.data;
    @(posedge clk);
  endtask

  task automatic expect_status(tbl_status_e status, string what);
    if (last_status != status) fail($sformatf("%s: status %0d, expected %0d", what, last_status,
                                              status));
  endtask

  task automatic write_filter(int f, int max_sdu, int gate, bit meter_enable, int meter,
                              bit block, bit blocked);
    bit [7:0][31:0] data = '0;
    bit [7:0][31:0] ref_rsp;
    data[0] = max_sdu;
    data[1] = gate;
    data[2] = {15'b0, meter_enable, 4'b0, 12'(meter)};
    data[3] = {30'b0, blocked, block};
    command(TBL_FILTER, TBL_OP_WRITE, f, data);
    expect_status(tbl_status_e'(model.filter_cmd(1, f, data, ref_rsp)), "filter write");
  endtask

  task automatic read_filter(int f);
    bit [7:0][31:0] ref_rsp;
    command(TBL_FILTER, TBL_OP_READ, f, '0);
    expect_status(tbl_status_e'(model.filter_cmd(0, f, '0, ref_rsp)), "filter read");
    if (last_data != ref_rsp) fail($sformatf("filter %0d read %h, expected %h", f, last_data,
                                             ref_rsp));
  endtask

  task automatic write_entry(int g, int e, bit open, bit ipv_valid, int ipv, int interval);
    bit [7:0][31:0] data = '0;
    bit [7:0][31:0] ref_rsp;
    data[0] = {27'b0, ipv_valid, 3'(ipv), open};
    data[1] = interval;
    command(TBL_GATE_LIST, TBL_OP_WRITE, g * 256 + e, data);
    expect_status(tbl_status_e'(model.list_cmd(1, g, e, data, ref_rsp)), "list write");
  endtask

  function automatic bit [7:0][31:0] gate_data(bit enable, bit admin_open, int length,
                                               int cycle_time, longint base, bit change,
                                               bit close_on_invalid = 0);
    bit [7:0][31:0] data = '0;
    data[0] = {15'b0, change, 6'b0, 1'b0, close_on_invalid, 2'b0, 4'b0, admin_open, enable};
    data[1] = length;
    data[2] = cycle_time;
    data[3] = 32'(base % NS_PER_SEC);
    data[4] = 32'(base / NS_PER_SEC);
    data[5] = 32'((base / NS_PER_SEC) >> 32);
    return data;
  endfunction

  task automatic write_gate(int g, bit [7:0][31:0] data, string what);
    int expected;
    command(TBL_GATE, TBL_OP_WRITE, g, data);
    expected = model.gate_write(g, data);
    expect_status(tbl_status_e'(expected), what);
  endtask

  task automatic read_gate(int g);
    command(TBL_GATE, TBL_OP_READ, g, '0);
  endtask

  function automatic longint swap_of(bit [7:0][31:0] data);
    return longint'({data[5][31:16], data[7]}) * NS_PER_SEC + longint'(data[6]);
  endfunction

  // frames of filters first to first + count - 1 ending on each side of time t, one cycle apart
  task automatic frames_around(longint t, int first, int count, int per_side);
    longint at = cycle_of(t);
    while (cycle < at - 40) @(posedge clk);
    at = cycle_of(t);
    for (int k = 0; k < per_side; k++) begin
      int g = first + $urandom_range(count - 1);
      plan(hit_frame(g), at - 1, $urandom_range(24));
      g = first + $urandom_range(count - 1);
      plan(hit_frame(g), at, $urandom_range(24));
    end
  endtask

  // list entries of the gate tests, one pattern a gate
  function automatic bit entry_open(int g, int e);
    return (e == 1) || (e == 0 && g[0]);
  endfunction

  initial begin
    longint base;
    longint swap;
    longint earliest;
    longint latest;
    bit [7:0][31:0] data;

    model = new(GCL_DEPTH, METER_COUNT);
    errors = 0;
    jump_at = -1;
    rst_n = 1'b0;
    op = '0;
    bus.wr_valid = 1'b0;
    bus.rd_valid = 1'b0;
    bus.wr_addr = '0;
    bus.rd_addr = '0;
    bus.wr_data = '0;
    bus.wr_strb = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (clear_done);
    $display("cleared after %0d cycles", cycle);
    if (cycle > 144) fail("clear took more than 144 cycles");

    // no-match drop on port 3, and an unmapped register
    @(posedge clk);
    bus.wr_valid <= 1'b1;
    bus.wr_addr <= 12'h00C;
    bus.wr_data <= 32'h1;
    bus.wr_strb <= 4'hF;
    @(posedge clk);
    bus.wr_valid <= 1'b0;
    @(negedge clk);
    if (!bus.wr_ack || bus.wr_err) fail("FILTER_PORT[3] write not acknowledged");
    model.no_match_drop[3] = 1;
    @(posedge clk);
    bus.rd_valid <= 1'b1;
    bus.rd_addr <= 12'h040;
    @(posedge clk);
    bus.rd_valid <= 1'b0;
    @(negedge clk);
    if (!bus.rd_ack || !bus.rd_err) fail("unmapped read not refused");

    // filters: SDU check, blocked state, no match, bypass and earlier drops
    write_filter(1, 200, 1, 1, 17, 0, 0);
    write_filter(2, 300, 2, 0, 0, 1, 0);
    write_filter(3, 0, 3, 1, METER_COUNT - 1, 0, 0);
    command(TBL_FILTER, TBL_OP_WRITE, 4, {32'b0, 32'b0, 32'b0, 32'b0, 32'b0,
                                           32'(METER_COUNT), 32'b0, 32'b0});
    expect_status(TBL_BAD_ARG, "meter above the count");
    command(TBL_FILTER, TBL_OP_WRITE, 1024, '0);
    expect_status(TBL_BAD_ARG, "filter index");
    command(TBL_FILTER, TBL_OP_ADD, 1, '0);
    expect_status(TBL_BAD_ARG, "filter operation");
    // every gate open by its admin state
    for (int g = 0; g < 4; g++) begin
      write_gate(g, gate_data(0, 1, 0, 0, 0, 0), "admin open");
    end
    begin
      tb_frame_t f;
      automatic longint at = cycle + 20;
      plan(hit_frame(1, 196), at, 0);
      plan(hit_frame(1, 197), at + 1, 0);
      f = hit_frame(2, 400);
      f.discarded = 1;
      plan(f, at + 2, 0);
      plan(hit_frame(2, 296), at + 3, 0);
      plan(hit_frame(2, 297), at + 4, 0);
      plan(hit_frame(2, 100), at + 5, 0);
      plan(hit_frame(3, 2000), at + 6, 0);
      f = hit_frame(1, 500);
      f.bypass = 1;
      plan(f, at + 7, 0);
      f = hit_frame(1);
      f.hit = 0;
      f.port = 3;
      plan(f, at + 8, 0);
      f.port = 0;
      plan(f, at + 9, 0);
      f = hit_frame(3);
      f.red = 1;
      plan(f, at + 10, 0);
    end
    drain();
    read_filter(2);
    write_filter(2, 300, 2, 0, 0, 1, 0);
    plan(hit_frame(2, 100), cycle + 20, 0);
    drain();
    read_filter(2);

    // gate lists: every gate runs entries of 82 ns from one base time, so all change together
    base = now_ns() + 250_000;
    for (int g = 0; g < GATE_COUNT; g++) begin
      write_filter(g, 0, g, 0, 0, 0, 0);
      for (int e = 0; e < 3; e++) begin
        write_entry(g, e, entry_open(g, e), e == 1, g + e, ENTRY_NS);
      end
      write_gate(g, gate_data(1, 0, 3, 3 * ENTRY_NS, base, 1), "gate list");
    end
    command(TBL_GATE_LIST, TBL_OP_READ, 5 * 256 + 1, '0);
    if (last_data[0] != {27'b0, 1'b1, 3'(6), 1'b1} || last_data[1] != ENTRY_NS)
      fail("list entry read back wrong");
    command(TBL_GATE_LIST, TBL_OP_WRITE, 5 * 256 + GCL_DEPTH, '0);
    expect_status(TBL_BAD_ARG, "list entry above the depth");
    read_gate(7);
    if (last_data[1][19:16] != 4'b0010) fail("gate 7 not pending");
    if (swap_of(last_data) != base) fail("swap time of a future base");
    for (int g = 0; g < GATE_COUNT; g++) model.install(g, base);
    while (now_ns() < base - 2000) @(posedge clk);
    for (int change = 0; change < 12; change++) begin
      frames_around(base + change * ENTRY_NS, 0, GATE_COUNT, 6);
    end
    drain();
    // the eight banks swap in the same cycles, so one pulse stands for up to eight gates
    if (swaps_seen < GATE_COUNT / 8) fail($sformatf("%0d swap interrupts for 256 gates",
                                                    swaps_seen));
    $display("all gates: %0d frames judged by a gate", gate_checks);

    // a short entry is refused and the running list stays
    write_entry(40, 1, 1, 0, 0, 81);
    write_gate(40, gate_data(1, 0, 3, 3 * ENTRY_NS, base, 1), "short entry");
    if (errors_seen != 1) fail("no error interrupt for a refused list");
    read_gate(40);
    if (last_data[1][19:16] != 4'b1001) fail("refused list: status not running and error");
    write_entry(40, 1, 1, 0, 0, ENTRY_NS);
    frames_around(now_ns() + 3000, 0, 64, 8);
    drain();

    // S5: a swap 5 cycles after a change starts an open entry before the record's refresh
    begin
      automatic longint cycle_start = base + ((now_ns() + 300_000 - base) / (3 * ENTRY_NS)) * (3 * ENTRY_NS);
      automatic longint change_b = cycle_start + 2 * ENTRY_NS;
      automatic longint swap_at = change_b + 13;
      for (int g = 0; g < 32; g++) begin
        write_entry(g, 0, 1, 1, 5, 100);
        write_entry(g, 1, 0, 0, 0, 100);
        write_gate(g, gate_data(1, 0, 2, 200, swap_at, 1), "swap list");
        model.install(g, swap_at);
      end
      swaps_seen = 0;
      while (now_ns() < change_b - 2000) @(posedge clk);
      frames_around(change_b, 0, 32, 6);
      frames_around(swap_at, 0, 32, 8);
      plan(hit_frame(3, 1500), cycle_of(swap_at), 2);
      plan(hit_frame(4), cycle_of(change_b) + 6, 3);
      frames_around(swap_at + 100, 0, 32, 6);
      frames_around(swap_at + 200, 0, 32, 6);
      drain();
      if (swaps_seen < 4) fail($sformatf("%0d swap interrupts for 32 gates", swaps_seen));
    end

    // a base time in the past starts at the next cycle start
    begin
      longint answered;
      data = gate_data(1, 0, 3, 3 * ENTRY_NS, 64'd500 * NS_PER_SEC + 7, 1);
      for (int e = 0; e < 3; e++) write_entry(41, e, entry_open(41, e), e == 1, 2, ENTRY_NS);
      earliest = now_ns();
      write_gate(41, data, "past base");
      repeat (300) @(posedge clk);
      latest = now_ns();
      read_gate(41);
      swap = swap_of(last_data);
      if (!model.swap_allowed(41, swap, earliest, latest))
        fail($sformatf("swap time %0d of a past base, computed between %0d and %0d", swap,
                       earliest, latest));
      model.install(41, swap);
      for (int k = 0; k < 4; k++) begin
        frames_around(swap + k * ENTRY_NS, 0, 42, 4);
      end
      drain();
    end

    // random frames on every gate, at random last-byte times
    begin
      automatic longint first = cycle + 60;
      for (int k = 0; k < 3000; k++) begin
        automatic tb_frame_t f = hit_frame($urandom_range(GATE_COUNT - 1), 60 + $urandom_range(1400));
        if (cycle + 50 > first + longint'(k)) @(posedge clk);
        while (cycle + 45 < first + longint'(k)) @(posedge clk);
        plan(f, first + longint'(k), $urandom_range(20));
      end
      drain();
      $display("random frames: %0d judged by a gate so far", gate_checks);
    end

    // S2: lists of 1 ms cycles on gates 32 to 39, short entries in the first 128 us and one long
    // entry after them; time changes of -37 s and then +37 s while the short entries run must
    // place every list again mid-cycle, not at its next cycle start
    begin
      longint list_base[8];
      for (int g = 0; g < 8; g++) begin
        for (int e = 0; e < S2_ENTRIES; e++) begin
          write_entry(32 + g, e, (e + g) % 2 == 1, e % 3 == 0, e % 8, int'(S2_ENTRY_NS));
        end
      end
      base = now_ns() + 40_000;
      for (int g = 0; g < 8; g++) begin
        list_base[g] = base + g * 500;
        write_gate(32 + g, gate_data(1, 0, S2_ENTRIES, int'(S2_CYCLE_NS), list_base[g], 1), "S2 list");
      end
      // the swap times are computed within a few hundred cycles of the answers
      repeat (1000) @(posedge clk);
      for (int g = 0; g < 8; g++) begin
        read_gate(32 + g);
        if (swap_of(last_data) != list_base[g]) fail($sformatf("gate %0d swaps at %0d, base %0d",
                                                               32 + g, swap_of(last_data),
                                                               list_base[g]));
        model.install(32 + g, list_base[g]);
      end
      frames_around(base + S2_ENTRY_NS, 32, 8, 4);
      drain();
    end
    for (int direction = 0; direction < 2; direction++) begin
      longint changed_ns;
      longint placed_latest;
      longint phase;
      longint cycle_start[8];
      bit known[8];
      longint boundary[$];
      int boundary_gate[$];
      automatic int remaining = 8;
      drain();
      while (now_ns() < base + 8_000) @(posedge clk);
      jump_at = cycle + 20;
      jump_units = (now_ns() + 20 * 3 + (direction == 0 ? -37 : 37) * NS_PER_SEC) * UNITS_PER_NS;
      base += (direction == 0 ? -37 : 37) * NS_PER_SEC;
      while (cycle < jump_at) @(posedge clk);
      changed_ns = now_ns();
      model.time_change();
      // right after the change every gate is in its admin state (closed here)
      for (int k = 0; k < 16; k++) plan(hit_frame(42 + k), cycle + longint'(k), 0);
      for (int k = 0; k < 16; k++) plan(hit_frame(32 + k % 8), cycle + 20 + longint'(k), 0);
      drain();
      foreach (known[g]) known[g] = 0;
      placed_latest = 0;
      while (remaining > 0 && cycle < jump_at + 20000) begin
        for (int g = 0; g < 8; g++) begin
          if (!known[g]) begin
            read_gate(32 + g);
            if (last_data[1][18] == 1'b0) begin
              known[g] = 1;
              remaining--;
              cycle_start[g] = swap_of(last_data);
              latest = now_ns();
              phase = (cycle_start[g] - (base + g * 500)) % S2_CYCLE_NS;
              if (phase != 0 || cycle_start[g] > latest + PLACE_LEAD ||
                  cycle_start[g] <= changed_ns + PLACE_LEAD - S2_CYCLE_NS) begin
                fail($sformatf("gate %0d placed in the cycle from %0d, time change at %0d",
                               32 + g, cycle_start[g], changed_ns));
              end
              model.place(32 + g, latest + PLACE_LEAD, cycle_start[g]);
              if (latest + PLACE_LEAD > placed_latest) placed_latest = latest + PLACE_LEAD;
            end
          end
        end
      end
      if (remaining != 0) fail("lists not placed again after a time change");
      $display("time change %s37 s: every list placed by %0d ns after the change",
               direction == 0 ? "-" : "+", placed_latest - changed_ns);
      if (placed_latest - changed_ns > PLACE_BOUND_CYCLES * 256 / 100 + PLACE_LEAD) begin
        fail($sformatf("placement later than %0d cycles and %0d ns", PLACE_BOUND_CYCLES,
                       PLACE_LEAD));
      end
      // two entry changes of every gate after its placement
      for (int g = 0; g < 8; g++) begin
        automatic longint next = cycle_start[g] +
            ((placed_latest + 200 - cycle_start[g]) / S2_ENTRY_NS + 1) * S2_ENTRY_NS;
        for (int k = 0; k < 2; k++) begin
          boundary.push_back(next + k * S2_ENTRY_NS);
          boundary_gate.push_back(32 + g);
        end
      end
      while (boundary.size() != 0) begin
        automatic int first = 0;
        foreach (boundary[k]) if (boundary[k] < boundary[first]) first = k;
        frames_around(boundary[first], boundary_gate[first], 1, 2);
        boundary.delete(first);
        boundary_gate.delete(first);
      end
      drain();
    end
    jump_at = -1;

    // closed-due-to-invalid-receive: a frame at the closed gate closes it for good
    begin
      longint start;
      for (int e = 0; e < 3; e++) write_entry(50, e, e == 1, 0, 0, ENTRY_NS);
      start = now_ns() + 20_000;
      write_gate(50, gate_data(1, 0, 3, 3 * ENTRY_NS, start, 1, 1), "close on invalid");
      model.install(50, start);
      while (now_ns() < start + 1000) @(posedge clk);
      for (int k = 0; k < 6; k++) frames_around(start + 2000 + k * ENTRY_NS, 50, 1, 1);
      for (int k = 0; k < 6; k++) plan(hit_frame(50), cycle + 5 + k * 7, 0);
      drain();
      read_gate(50);
      if (!last_data[0][9]) fail("closed-due-to-invalid-receive not set");
      data = gate_data(1, 0, 3, 3 * ENTRY_NS, start, 0, 1);
      write_gate(50, data, "clear invalid");
      for (int k = 0; k < 6; k++) frames_around(now_ns() + 3000 + k * ENTRY_NS, 50, 1, 1);
      drain();
    end

    // a disabled gate is in its admin state
    write_gate(51, gate_data(0, 1, 3, 3 * ENTRY_NS, base, 0), "disable");
    frames_around(now_ns() + 2000, 51, 1, 4);
    drain();

    // refused parameters keep the running list and raise the error interrupt
    begin
      automatic int unsigned errors_before = errors_seen;
      write_gate(52, gate_data(1, 0, 0, 3 * ENTRY_NS, base, 1), "empty list");
      write_gate(52, gate_data(1, 0, GCL_DEPTH + 1, 3 * ENTRY_NS, base, 1), "list past the depth");
      write_gate(52, gate_data(1, 0, 1, ENTRY_NS - 1, base, 1), "cycle time below an entry");
      write_gate(52, gate_data(1, 0, 1, int'(NS_PER_SEC), base, 1), "cycle time of a second");
      data = gate_data(1, 0, 1, 3 * ENTRY_NS, base, 1);
      data[3] = 32'(NS_PER_SEC);
      write_gate(52, data, "base nanoseconds of a second");
      repeat (4) @(posedge clk);
      if (errors_seen != errors_before + 5) begin
        fail($sformatf("%0d error interrupts for five refused lists", errors_seen - errors_before));
      end
      read_gate(52);
      if (last_data[1][19:16] != 4'b1001) fail("refused parameters: status not running and error");
    end

    // a one-entry list swaps in at its base time; the reference does not follow this gate's
    // list placed again after the time changes, so only frames after the swap are judged
    begin
      longint start;
      write_entry(53, 0, 1, 1, 4, ENTRY_NS);
      start = now_ns() + 20_000;
      write_gate(53, gate_data(1, 0, 1, ENTRY_NS, start, 1), "one entry");
      repeat (300) @(posedge clk);
      read_gate(53);
      if (swap_of(last_data) != start) fail("swap time of a one-entry list");
      model.install(53, start);
      while (now_ns() < start - 2000) @(posedge clk);
      for (int k = 0; k < 3; k++) begin
        frames_around(start + longint'(ENTRY_NS) / 2 + k * ENTRY_NS, 53, 1, 2);
      end
      drain();
    end

    $display("frames %0d, judged by a gate %0d, counter events %0d", frames_checked,
             gate_checks, events_checked);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
