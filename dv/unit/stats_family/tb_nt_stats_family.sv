module tb_nt_stats_family;

  import nt_pkg::*;

  import "DPI-C" function int unsigned tb_header_value(
    input int key,
    input int arg
  );

  parameter int NUM_PORTS = 8;
  parameter int METER_COUNT = 1024;
  parameter bit CARRY_PHASE = 1;

  localparam int WATCHDOG_CYCLES = 1_500_000;
  localparam int COUNTERS_A_PORT = 32;
  localparam int BYTES_MAX = (1 << (LEN_W + 1)) - 1;
  localparam logic [63:0] CARRY = 64'h1_0000_0000;
  localparam logic [63:0] NEAR = 64'h0040_0000;
  localparam int COPY_BOUND = 8;
  localparam int CLEAR_LIMIT = 304;
  localparam int RANDOM_CYCLES = 40_000;
  localparam logic [63:0] CARRY_START = CARRY - 64 * NEAR;
  localparam int TILE_DEPTH = 128;

  // family region offsets, from the interface reference
  localparam logic [11:0] FAMILY_SELECT = 12'h000;
  localparam logic [11:0] FAMILY_COUNT = 12'h100;
  localparam int FAMILY_SHIFT = 16;
  localparam logic [15:0] FAMILY_BASE = 16'h3000;
  localparam logic [15:0] COUNTER_BASE = 16'h2000;

  // keys of the software header's values, as tb_nt_stats_family.cpp numbers them
  typedef enum int {
    KEY_FAMILY_SELECT,
    KEY_FAMILY_COUNT_LO,
    KEY_FAMILY_COUNT_HI,
    KEY_FAMILY_COUNTERS,
    KEY_FAMILY_SELECT_MAKE,
    KEY_FAMILY_ID,
    KEY_FILTER_COUNT,
    KEY_FRER_COUNT,
    KEY_COUNTER_LO,
    KEY_COUNTER_HI,
    KEY_CNT_PER_PORT,
    KEY_HOST_PORT,
    KEY_CNT_ID
  } header_key_e;

  typedef logic [FAMILY_CNT_NUM-1:0][63:0] row_t;

  logic clk;
  logic rst_n;
  logic clear_done;
  port_cnt_ev_t [MAX_DEST-1:0] events;
  family_ev_t [FAMILY_NUM-1:0] family_ev;
  family_ev_t individual_ev;

  nt_reg_bus_if family_bus ();
  nt_cnt_rd_if cnt_rd ();

  nt_stats #(
      .NUM_PORTS  (NUM_PORTS),
      .METER_COUNT(METER_COUNT)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .events    (events),
      .family_ev (family_ev),
      .recovery_individual_ev(individual_ev),
      .family_bus(family_bus.device),
      .rd        (cnt_rd.server),
      .clear_done(clear_done)
  );

  nt_stats_bind stats_binds ();
  nt_reg_bus_bind reg_bus_binds ();

  int unsigned cycle;
  int unsigned num_copies;
  int unsigned num_reads;

  function automatic void fail(string text);
    $fatal(1, "cycle %0d: %s", cycle, text);
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic int family_rows(int f);
    if (f == int'(FAMILY_FILTER)) return FILTER_COUNT;
    if (f == int'(FAMILY_METER)) return METER_COUNT;
    return FRER_COUNT;
  endfunction

  function automatic bit port_present(int p);
    return p < NUM_PORTS || p == HOST_PORT;
  endfunction

  // reference counters
  row_t family_model[FAMILY_NUM][int];
  logic [63:0] port_model[MAX_DEST][COUNTERS_A_PORT];

  // cycles in which every counter of every port counted, the byte counters the largest frame
  logic [63:0] full_events;

  // the recovery family takes two updates a cycle, and a copy needs a cycle with fewer
  // updates than that for each of its parts
  function automatic int family_parts(int f);
    return f == int'(FAMILY_RECOVERY) ? 2 : 1;
  endfunction

  function automatic row_t family_value(int f, int row);
    if (!family_model[f].exists(row)) return '0;
    return family_model[f][row];
  endfunction

  // stimulus modes
  typedef enum int {
    MODE_OFF,
    MODE_CARRY,
    MODE_RANDOM
  } mode_e;

  mode_e mode;
  int hot_row[FAMILY_NUM];
  int unsigned slot_percent;

  // a copy being watched: every value its row takes from the write to the answer
  bit watching;
  int watch_family;
  int watch_row;
  row_t watch_history[$];
  int watch_quiet;
  int watch_after_slot;
  bit write_started;
  int unsigned write_cycle;

  // a port counter read being watched
  bit port_watching;
  int port_watch_port;
  int port_watch_cnt;
  logic [63:0] port_history[$];

  function automatic family_ev_t family_event(int f, int row, bit hot);
    family_ev_t ev;
    ev.valid = 1'b1;
    ev.index = FAMILY_INDEX_W'(row);
    if (hot) begin
      // every counter counts, the odd ones in whole bytes of the largest frame
      ev.inc = '1;
      ev.add_bytes = 8'hAA;
      ev.bytes = (LEN_W + 1)'(BYTES_MAX);
    end else begin
      ev.inc = FAMILY_CNT_NUM'($urandom);
      ev.add_bytes = FAMILY_CNT_NUM'($urandom);
      ev.bytes = (LEN_W + 1)'($urandom);
    end
    return ev;
  endfunction

  function automatic void family_apply(int f, family_ev_t ev);
    row_t value;
    value = family_value(f, int'(ev.index));
    for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
      if (ev.inc[n]) begin
        value[n] += ev.add_bytes[n] ? 64'(ev.bytes) : 64'd1;
      end
    end
    family_model[f][int'(ev.index)] = value;
  endfunction

  function automatic logic [63:0] port_value(int p, int n);
    if (n == int'(CNT_RX_BYTES) || n == int'(CNT_TX_BYTES)) begin
      return port_model[p][n] + full_events * BYTES_MAX;
    end
    return port_model[p][n] + full_events;
  endfunction

  function automatic void port_apply(int p, port_cnt_ev_t ev);
    for (int n = 0; n < COUNTERS_A_PORT; n++) begin
      if (n == int'(CNT_RX_BYTES)) begin
        if (ev.inc[CNT_RX_FRAMES]) port_model[p][n] += 64'(ev.rx_bytes);
      end else if (n == int'(CNT_TX_BYTES)) begin
        if (ev.inc[CNT_TX_FRAMES]) port_model[p][n] += 64'(ev.tx_bytes);
      end else if (ev.inc[n]) begin
        port_model[p][n] += 64'd1;
      end
    end
  endfunction

  function automatic int family_row(int f, bit hot);
    return hot || $urandom_range(3) == 0 ? hot_row[f] : $urandom_range(family_rows(f) - 1);
  endfunction

  // events: a slot without a port event stands for a maintenance slot, which carries one
  // recovery update (a scan visit) and no other family update; other cycles carry two
  // recovery updates (a frame that meets an individual and a sequence function)
  initial begin
    events = '0;
    family_ev = '0;
    individual_ev = '0;
    forever begin
      bit slot;
      int updates;
      @(negedge clk);
      events = '0;
      family_ev = '0;
      individual_ev = '0;

      if (watching && family_bus.wr_ack) watching = 0;
      if (port_watching && cnt_rd.rsp_valid) port_watching = 0;

      slot = mode == MODE_OFF || $urandom_range(99) < slot_percent;
      if (rst_n && !slot) begin
        for (int f = 0; f < FAMILY_NUM; f++) begin
          int row;
          bit hot;
          if (mode == MODE_RANDOM && $urandom_range(9) == 0) continue;
          hot = mode == MODE_CARRY && $urandom_range(15) != 0;
          row = family_row(f, hot);
          family_ev[f] = family_event(f, row, hot);
          family_apply(f, family_ev[f]);
        end
        if (mode == MODE_CARRY || $urandom_range(9) != 0) begin
          bit hot;
          hot = mode == MODE_CARRY && $urandom_range(15) != 0;
          individual_ev = family_event(int'(FAMILY_RECOVERY), family_row(int'(FAMILY_RECOVERY), hot), hot);
          family_apply(int'(FAMILY_RECOVERY), individual_ev);
        end
        for (int p = 0; p < MAX_DEST; p++) begin
          if (!port_present(p)) continue;
          if (mode == MODE_CARRY) begin
            events[p].inc = '1;
            events[p].rx_bytes = (LEN_W + 1)'(BYTES_MAX);
            events[p].tx_bytes = (LEN_W + 1)'(BYTES_MAX);
          end else begin
            events[p].inc = PORT_CNT_NUM'({$urandom, $urandom});
            events[p].rx_bytes = (LEN_W + 1)'($urandom);
            events[p].tx_bytes = (LEN_W + 1)'($urandom);
            port_apply(p, events[p]);
          end
        end
        if (mode == MODE_CARRY) full_events++;
      end
      if (rst_n && slot && mode != MODE_OFF && (mode == MODE_CARRY || $urandom_range(1) != 0)) begin
        family_ev[FAMILY_RECOVERY] = family_event(int'(FAMILY_RECOVERY),
                                                  family_row(int'(FAMILY_RECOVERY), 1'b0), 1'b0);
        family_apply(int'(FAMILY_RECOVERY), family_ev[FAMILY_RECOVERY]);
      end

      if (watching) begin
        watch_history.push_back(family_value(watch_family, watch_row));
        if (watch_quiet >= family_parts(watch_family)) begin
          watch_after_slot++;
          if (watch_after_slot > COPY_BOUND) begin
            fail($sformatf("family %0d row %0d copy not answered %0d cycles after its free slots",
                           watch_family, watch_row, COPY_BOUND));
          end
        end
        // the copy can use a free slot from the cycle after its write
        updates = int'(family_ev[watch_family].valid);
        if (watch_family == int'(FAMILY_RECOVERY)) updates += int'(individual_ev.valid);
        if (write_started && cycle > write_cycle && updates < family_parts(watch_family)) begin
          watch_quiet++;
        end
      end
      if (port_watching) port_history.push_back(port_value(port_watch_port, port_watch_cnt));
    end
  end

  // family region accesses
  task automatic bus_write(logic [11:0] offset, logic [31:0] data, output logic err);
    @(negedge clk);
    write_started = 1;
    write_cycle = cycle;
    family_bus.wr_valid = 1'b1;
    family_bus.wr_addr  = offset;
    family_bus.wr_data  = data;
    family_bus.wr_strb  = 4'hF;
    @(negedge clk);
    family_bus.wr_valid = 1'b0;
    family_bus.wr_addr  = 12'($urandom);
    family_bus.wr_data  = $urandom;
    while (!family_bus.wr_ack) @(negedge clk);
    err = family_bus.wr_err;
  endtask

  task automatic bus_read(logic [11:0] offset, output logic [31:0] data, output logic err);
    @(negedge clk);
    family_bus.rd_valid = 1'b1;
    family_bus.rd_addr  = offset;
    @(negedge clk);
    family_bus.rd_valid = 1'b0;
    family_bus.rd_addr  = 12'($urandom);
    while (!family_bus.rd_ack) @(negedge clk);
    data = family_bus.rd_data;
    err  = family_bus.rd_err;
  endtask

  task automatic read_snapshot(output row_t value);
    for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
      logic [31:0] low;
      logic [31:0] high;
      logic err;
      bus_read(FAMILY_COUNT + 12'(8 * n), low, err);
      if (err) fail($sformatf("FAMILY_COUNT_LO[%0d] read refused", n));
      bus_read(FAMILY_COUNT + 12'(8 * n + 4), high, err);
      if (err) fail($sformatf("FAMILY_COUNT_HI[%0d] read refused", n));
      value[n] = {high, low};
    end
  endtask

  // a copy must equal the row at one point between its write and its answer
  task automatic copy_row(int f, int row, output row_t value);
    logic err;
    bit found;
    watch_family = f;
    watch_row = row;
    watch_history.delete();
    watch_quiet = 0;
    watch_after_slot = 0;
    write_started = 0;
    watching = 1;
    bus_write(FAMILY_SELECT, (32'(f) << FAMILY_SHIFT) | 32'(row), err);
    if (err) fail($sformatf("FAMILY_SELECT of family %0d row %0d refused", f, row));
    read_snapshot(value);
    found = 0;
    foreach (watch_history[k]) begin
      if (watch_history[k] == value) found = 1;
    end
    if (!found) begin
      fail($sformatf("family %0d row %0d copy %h is no value the row took (%0d, last %h)", f,
                     row, value, watch_history.size(), watch_history[$]));
    end
    num_copies++;
  endtask

  // a port counter read must equal the counter at one point between request and answer
  task automatic port_read(int p, int n, output logic [63:0] value);
    bit found;
    port_watch_port = p;
    port_watch_cnt = n;
    port_history.delete();
    port_watching = 1;
    repeat (2) @(negedge clk);
    cnt_rd.req_valid = 1'b1;
    cnt_rd.req_index = 16'(p * COUNTERS_A_PORT + n);
    while (!cnt_rd.req_ready) @(negedge clk);
    @(negedge clk);
    cnt_rd.req_valid = 1'b0;
    cnt_rd.req_index = 16'($urandom);
    while (!cnt_rd.rsp_valid) @(negedge clk);
    value = cnt_rd.rsp_data;
    found = 0;
    foreach (port_history[k]) begin
      if (port_history[k] == value) found = 1;
    end
    if (!found) begin
      fail($sformatf("port %0d counter %0d read %h is no value it took (last %h)", p, n, value,
                     port_history[$]));
    end
    num_reads++;
  endtask

  function automatic logic [63:0] hot_bytes(int f);
    row_t value;
    value = family_value(f, hot_row[f]);
    return value[1];
  endfunction

  function automatic bit family_carried();
    for (int f = 0; f < FAMILY_NUM; f++) begin
      if (hot_bytes(f) < CARRY + NEAR) return 0;
    end
    return 1;
  endfunction

  function automatic bit port_carried();
    for (int p = 0; p < MAX_DEST; p++) begin
      if (port_present(p) && port_value(p, int'(CNT_TX_BYTES)) < CARRY + NEAR) return 0;
    end
    return 1;
  endfunction

  // Counting from zero to 2^32 takes 671,000 cycles, so the byte counters of the carry phase are
  // loaded into the RAM tiles at CARRY_START while no event counts. A port row is loaded in the
  // cycle after the sweep has written it back, so the next visit starts from the new value, and
  // only the first part of the recovery family is loaded, since a copy adds the two.
  event load_families;

  for (genvar f = 0; f < FAMILY_NUM; f++) begin : g_load_family
    localparam int ROWS_F = f == int'(FAMILY_FILTER) ? FILTER_COUNT
        : f == int'(FAMILY_METER) ? METER_COUNT : FRER_COUNT;

    for (genvar tile = 0; tile < ROWS_F / TILE_DEPTH; tile++) begin : g_tile
      always @(load_families) begin
        if (hot_row[f] / TILE_DEPTH == tile) begin
          dut.g_family[f].u_family.g_part[0].u_ram.g_tiles.g_row[tile].g_column[1].u_tile
              .mem[hot_row[f]%TILE_DEPTH] = CARRY_START;
        end
      end
    end
  end

  task automatic load_port_row(int row);
    while (!(dut.ram_write_enable && int'(dut.ram_write_addr) == row)) @(negedge clk);
    @(negedge clk);
    case (row / TILE_DEPTH)
      0: dut.u_ram.g_tiles.g_row[0].g_column[0].u_tile.mem[row%TILE_DEPTH] = CARRY_START;
      1: dut.u_ram.g_tiles.g_row[1].g_column[0].u_tile.mem[row%TILE_DEPTH] = CARRY_START;
      default: dut.u_ram.g_tiles.g_row[2].g_column[0].u_tile.mem[row%TILE_DEPTH] = CARRY_START;
    endcase
  endtask

  task automatic load_near_carry();
    idle(8);
    ->load_families;
    for (int f = 0; f < FAMILY_NUM; f++) begin
      row_t value;
      value = family_value(f, hot_row[f]);
      value[1] = CARRY_START;
      family_model[f][hot_row[f]] = value;
    end
    for (int p = 0; p < MAX_DEST; p++) begin
      if (!port_present(p)) continue;
      load_port_row(p * COUNTERS_A_PORT + int'(CNT_RX_BYTES));
      load_port_row(p * COUNTERS_A_PORT + int'(CNT_TX_BYTES));
      port_model[p][CNT_RX_BYTES] = CARRY_START;
      port_model[p][CNT_TX_BYTES] = CARRY_START;
    end
    @(negedge clk);
  endtask

  // copies of each family's hot row while its byte counters pass 2^32
  int below_carry[FAMILY_NUM];
  int above_carry[FAMILY_NUM];

  task automatic family_carry_reads();
    int f;
    f = 0;
    while (!family_carried()) begin
      row_t value;
      copy_row(f, hot_row[f], value);
      if (value[1] < CARRY && value[1] >= CARRY - NEAR) below_carry[f]++;
      if (value[1] >= CARRY && value[1] < CARRY + NEAR) above_carry[f]++;
      f = (f + 1) % FAMILY_NUM;
    end
  endtask

  int port_below_carry;
  int port_above_carry;

  task automatic port_carry_reads();
    while (!port_carried()) begin
      logic [63:0] value;
      int p;
      int n;
      do p = $urandom_range(MAX_DEST - 1); while (!port_present(p));
      n = $urandom_range(1) != 0 ? int'(CNT_TX_BYTES) : int'(CNT_RX_BYTES);
      port_read(p, n, value);
      if (value < CARRY && value >= CARRY - NEAR) port_below_carry++;
      if (value >= CARRY && value < CARRY + NEAR) port_above_carry++;
    end
  endtask

  task automatic random_copies(int count);
    repeat (count) begin
      row_t value;
      int f;
      int row;
      f = $urandom_range(FAMILY_NUM - 1);
      case ($urandom_range(3))
        0: row = hot_row[f];
        1: row = family_rows(f) - 1;
        default: row = $urandom_range(family_rows(f) - 1);
      endcase
      copy_row(f, row, value);
    end
  endtask

  task automatic random_port_reads(int count);
    repeat (count) begin
      logic [63:0] value;
      int p;
      do p = $urandom_range(MAX_DEST - 1); while (!port_present(p));
      port_read(p, $urandom_range(COUNTERS_A_PORT - 1), value);
    end
  endtask

  // a row or family that does not exist is refused and leaves the snapshot alone
  task automatic refused_selects();
    row_t kept;
    row_t reread;
    logic [31:0] select_before;
    logic [31:0] select_after;
    logic err;
    copy_row(int'(FAMILY_METER), METER_COUNT - 1, kept);
    bus_read(FAMILY_SELECT, select_before, err);
    for (int f = 0; f < FAMILY_NUM; f++) begin
      bus_write(FAMILY_SELECT, (32'(f) << FAMILY_SHIFT) | 32'(family_rows(f)), err);
      if (!err) fail($sformatf("FAMILY_SELECT of family %0d row %0d taken", f, family_rows(f)));
    end
    bus_write(FAMILY_SELECT, (32'(FAMILY_FILTER) << FAMILY_SHIFT) | 32'h1FFF, err);
    if (!err) fail("FAMILY_SELECT of row 8191 taken");
    bus_read(FAMILY_SELECT, select_after, err);
    if (err || select_after != select_before) fail("refused FAMILY_SELECT changed the select");
    read_snapshot(reread);
    if (reread != kept) fail("refused FAMILY_SELECT changed the snapshot");
    bus_read(12'h004, select_after, err);
    if (!err) fail("offset 0x004 read taken");
    bus_read(FAMILY_COUNT + 12'(8 * FAMILY_CNT_NUM), select_after, err);
    if (!err) fail("offset past the last count read taken");
    // a count register is read-only, so a write is taken and ignored
    bus_write(FAMILY_COUNT, 32'h0, err);
    if (err) fail("FAMILY_COUNT_LO[0] write refused");
    read_snapshot(reread);
    if (reread != kept) fail("FAMILY_COUNT_LO[0] write changed the snapshot");
  endtask

  // the software header must agree with the interface reference
  task automatic header_check();
    logic [31:0] header;
    for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
      if (tb_header_value(KEY_FAMILY_COUNT_LO, n) != 32'(FAMILY_BASE) + 32'(FAMILY_COUNT) + 8 * n
          || tb_header_value(KEY_FAMILY_COUNT_HI, n)
          != 32'(FAMILY_BASE) + 32'(FAMILY_COUNT) + 8 * n + 4) begin
        fail($sformatf("header FAMILY_COUNT[%0d] offsets differ", n));
      end
    end
    if (tb_header_value(KEY_FAMILY_SELECT, 0) != 32'(FAMILY_BASE) + 32'(FAMILY_SELECT)) begin
      fail("header FAMILY_SELECT offset differs");
    end
    if (tb_header_value(KEY_FAMILY_COUNTERS, 0) != FAMILY_CNT_NUM) fail("header family width");
    for (int f = 0; f < FAMILY_NUM; f++) begin
      if (tb_header_value(KEY_FAMILY_ID, f) != f) fail($sformatf("header family %0d id", f));
      header = tb_header_value(KEY_FAMILY_SELECT_MAKE, (f << FAMILY_SHIFT) | (family_rows(f) - 1));
      if (header != ((32'(f) << FAMILY_SHIFT) | 32'(family_rows(f) - 1))) begin
        fail($sformatf("header FAMILY_SELECT_MAKE of family %0d gives %h", f, header));
      end
    end
    if (tb_header_value(KEY_FILTER_COUNT, 0) != FILTER_COUNT) fail("header filter count");
    if (tb_header_value(KEY_FRER_COUNT, 0) != FRER_COUNT) fail("header recovery count");
    if (tb_header_value(KEY_CNT_PER_PORT, 0) != COUNTERS_A_PORT) fail("header counters a port");
    if (tb_header_value(KEY_HOST_PORT, 0) != HOST_PORT) fail("header host port");
    for (int p = 0; p < MAX_DEST; p++) begin
      for (int n = 0; n < COUNTERS_A_PORT; n++) begin
        if (tb_header_value(KEY_COUNTER_LO, p * COUNTERS_A_PORT + n)
            != 32'(COUNTER_BASE) + 32'h100 * p + 8 * n
            || tb_header_value(KEY_COUNTER_HI, p * COUNTERS_A_PORT + n)
            != 32'(COUNTER_BASE) + 32'h100 * p + 8 * n + 4) begin
          fail($sformatf("header counter %0d of port %0d offsets differ", n, p));
        end
      end
    end
    // every named port counter, in the order of the interface reference
    for (int n = 0; n <= int'(CNT_TX_OVERRUN); n++) begin
      if (tb_header_value(KEY_CNT_ID, n) != n) fail($sformatf("header port counter %0d", n));
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    row_t value;
    logic err;
    int unsigned reset_cycle;

    rst_n = 1'b0;
    mode = MODE_OFF;
    slot_percent = 12;
    family_bus.wr_valid = 1'b0;
    family_bus.rd_valid = 1'b0;
    family_bus.wr_addr = '0;
    family_bus.wr_data = '0;
    family_bus.wr_strb = '0;
    family_bus.rd_addr = '0;
    cnt_rd.req_valid = 1'b0;
    cnt_rd.req_index = '0;
    for (int p = 0; p < MAX_DEST; p++) begin
      for (int n = 0; n < COUNTERS_A_PORT; n++) port_model[p][n] = '0;
    end
    full_events = '0;
    for (int f = 0; f < FAMILY_NUM; f++) hot_row[f] = $urandom_range(family_rows(f) - 1);
    hot_row[FAMILY_METER] = METER_COUNT - 1;
    header_check();
    idle(4);
    @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;

    // a copy during the clear loads zeros
    bus_write(FAMILY_SELECT, (32'(FAMILY_METER) << FAMILY_SHIFT) | 32'(METER_COUNT - 1), err);
    if (err) fail("FAMILY_SELECT during the clear refused");
    if (clear_done) fail("counters cleared before the copy during the clear");
    read_snapshot(value);
    if (value != '0) fail("copy during the clear is not zero");
    while (!clear_done) @(negedge clk);
    $display("tb_nt_stats_family: counters cleared at cycle %0d, %0d after reset", cycle,
             cycle - reset_cycle);
    if (cycle - reset_cycle > CLEAR_LIMIT) fail("counters cleared later than the initialization budget");

    // byte counters of every family and every port past 2^32, at one event a cycle
    if (CARRY_PHASE) begin
      load_near_carry();
      mode = MODE_CARRY;
      fork
        family_carry_reads();
        port_carry_reads();
      join
      for (int f = 0; f < FAMILY_NUM; f++) begin
        if (below_carry[f] == 0 || above_carry[f] == 0) begin
          fail($sformatf("family %0d: %0d copies just below 2^32 and %0d just above", f,
                         below_carry[f], above_carry[f]));
        end
        $display("tb_nt_stats_family: family %0d row %0d bytes %h: %0d copies under 2^32, %0d over",
                 f, hot_row[f], hot_bytes(f), below_carry[f], above_carry[f]);
      end
      if (port_below_carry == 0 || port_above_carry == 0) fail("no port byte read around 2^32");
      $display("tb_nt_stats_family: port bytes, %0d reads below 2^32, %0d above", port_below_carry,
               port_above_carry);
    end

    // every family and port with random events at one a cycle
    mode = MODE_RANDOM;
    fork
      random_copies(RANDOM_CYCLES / 60);
      random_port_reads(RANDOM_CYCLES / 6);
    join
    refused_selects();

    // with the events stopped every copy and read is exact
    mode = MODE_OFF;
    idle(8);
    for (int f = 0; f < FAMILY_NUM; f++) begin
      copy_row(f, hot_row[f], value);
      if (value != family_value(f, hot_row[f])) fail($sformatf("family %0d final copy", f));
    end
    for (int p = 0; p < MAX_DEST; p++) begin
      if (!port_present(p)) continue;
      for (int n = 0; n < COUNTERS_A_PORT; n++) begin
        logic [63:0] count;
        port_read(p, n, count);
      end
    end

    $display("tb_nt_stats_family: %0d ports, %0d meters, %0d copies, %0d port reads, %0d cycles",
             NUM_PORTS, METER_COUNT, num_copies, num_reads, cycle);
    $finish;
  end

endmodule
