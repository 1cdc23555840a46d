module tb_nt_regs;

  import nt_pkg::*;

  parameter int NUM_PORTS = 8;
  parameter int STREAM_TABLE_SIZE = 4096;
  parameter int METER_COUNT = 1024;
  parameter int FRER_HISTORY = 32;
  parameter int GCL_DEPTH = 64;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int TXTS_DEPTH = 16;
  localparam int NUM_COUNTERS = 32;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [47:0] SEC_BASE = 48'h0123_0000_0000;
  localparam int BYTES_PER_EVENT_MAX = (1 << (LEN_W + 1)) - 1;

  // register addresses, from the interface reference
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] BUILD = 16'h0004;
  localparam logic [15:0] STATUS = 16'h0008;
  localparam logic [15:0] SCRATCH = 16'h000C;
  localparam logic [15:0] IRQ_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] TIME_SET_NS = 16'h0108;
  localparam logic [15:0] TIME_SET_SEC_LO = 16'h010C;
  localparam logic [15:0] TIME_SET_SEC_HI = 16'h0110;
  localparam logic [15:0] TIME_ADJUST_NS = 16'h0114;
  localparam logic [15:0] TIME_CMD = 16'h0118;
  localparam logic [15:0] TIME_NS = 16'h0120;
  localparam logic [15:0] TIME_SEC_LO = 16'h0124;
  localparam logic [15:0] TIME_SEC_HI = 16'h0128;
  localparam logic [15:0] TXTS_INFO = 16'h0180;
  localparam logic [15:0] TXTS_NS = 16'h0184;
  localparam logic [15:0] TXTS_SEC_LO = 16'h0188;
  localparam logic [15:0] TXTS_SEC_HI = 16'h018C;
  localparam logic [15:0] TBL_CMD = 16'h0200;
  localparam logic [15:0] TBL_INDEX = 16'h0204;
  localparam logic [15:0] TBL_STATUS = 16'h0208;
  localparam logic [15:0] TBL_DATA0 = 16'h0220;
  localparam logic [15:0] FAMILY_SELECT = 16'h3000;
  localparam logic [15:0] FAMILY_COUNT = 16'h3100;
  localparam int FAMILY_HOT_ROWS = 4;

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_OTHER
  } access_e;

  typedef struct {
    access_e access;
    logic [31:0]     reset_value;
    logic [31:0]     mask;
  } reg_info_t;

  logic clk;
  logic rst_n;
  logic init_allowed;
  logic init_done;
  logic clear_done;
  cfg_t cfg;
  logic irq;
  port_cnt_ev_t [MAX_DEST-1:0] events;
  port_mask_t link_fault;

  nt_axil_if axil ();
  nt_time_ctl_if time_ctl ();
  nt_tbl_cmd_if tbl ();
  nt_cnt_rd_if cnt_rd ();
  nt_txts_if txts ();

  // unit register regions answer with an error here
  nt_reg_bus_if family_bus ();
  nt_reg_bus_if stream_bus ();
  nt_reg_bus_if filter_bus ();
  nt_reg_bus_if meter_bus ();
  nt_reg_bus_if frer_bus ();
  nt_reg_bus_if sched_bus ();
  nt_reg_bus_if mm_bus ();
  nt_reg_bus_if edit_bus ();

  nt_reg_bus_null u_stream_bus_null (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (stream_bus.device)
  );

  nt_reg_bus_null u_filter_bus_null (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (filter_bus.device)
  );

  nt_reg_bus_null u_meter_bus_null (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (meter_bus.device)
  );

  nt_reg_bus_null u_frer_bus_null (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (frer_bus.device)
  );

  nt_reg_bus_null u_sched_bus_null (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (sched_bus.device)
  );

  nt_reg_bus_null u_mm_bus_null (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (mm_bus.device)
  );

  nt_reg_bus_null u_edit_bus_null (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (edit_bus.device)
  );

  family_ev_t [FAMILY_NUM-1:0] family_ev;

  nt_regs #(
      .NUM_PORTS        (NUM_PORTS),
      .STREAM_TABLE_SIZE(STREAM_TABLE_SIZE),
      .METER_COUNT      (METER_COUNT),
      .FRER_HISTORY     (FRER_HISTORY),
      .GCL_DEPTH        (GCL_DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .axil      (axil.subordinate),
      .cfg       (cfg),
      .time_ctl  (time_ctl.client),
      .tbl       (tbl.client),
      .cnt_rd    (cnt_rd.client),
      .txts      (txts.sink),
      .family_bus(family_bus.host),
      .stream_bus(stream_bus.host),
      .filter_bus(filter_bus.host),
      .meter_bus (meter_bus.host),
      .frer_bus  (frer_bus.host),
      .sched_bus (sched_bus.host),
      .mm_bus    (mm_bus.host),
      .edit_bus  (edit_bus.host),
      .link_fault(link_fault),
      .unit_irq  ('0),
      .irq       (irq)
  );

  nt_stats #(
      .NUM_PORTS  (NUM_PORTS),
      .METER_COUNT(METER_COUNT)
  ) stats (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .events                (events),
      .family_ev             (family_ev),
      .recovery_individual_ev('0),
      .family_bus            (family_bus.device),
      .rd                    (cnt_rd.server),
      .clear_done            (clear_done)
  );

  nt_regs_bind regs_binds ();
  nt_stats_bind stats_binds ();
  nt_reg_bus_bind reg_bus_binds ();

  assign init_done = init_allowed && clear_done;

  // register model
  reg_info_t          info                  [logic      [15:0]];
  logic        [31:0] model                 [logic      [15:0]];
  logic        [63:0] counter_model         [MAX_DEST]          [NUM_COUNTERS];
  logic        [63:0] counter_snapshot      [       $];
  logic        [31:0] high_expected;
  logic        [47:0] txts_model_sec        [       $];
  logic        [31:0] txts_model_ns         [       $];
  logic        [11:0] txts_model_info       [       $];
  int unsigned        txts_lost_count;

  int unsigned        cycle;
  int unsigned        num_checks;
  int unsigned        num_errors_seen;
  int unsigned        b_ready_percent = 100;
  int unsigned        r_ready_percent = 100;
  bit                 events_on;
  bit                 bytes_flood;
  bit                 full_rate;
  bit                 txts_random;

  function automatic bit port_present(int p);
    return p < NUM_PORTS || p == HOST_PORT;
  endfunction

  // expected mapping, typed in from the register tables
  function automatic bit mapped(logic [15:0] address);
    logic [15:0] word = {address[15:2], 2'b00};
    if (word <= 16'h0024) return 1;
    if (word >= 16'h0100 && word <= 16'h0118) return 1;
    if (word >= 16'h0120 && word <= 16'h0128) return 1;
    if (word >= 16'h0180 && word <= 16'h018C) return 1;
    if (word >= 16'h0200 && word <= 16'h0208) return 1;
    if (word >= 16'h0220 && word <= 16'h023C) return 1;
    if (word >= 16'h1000 && word < 16'h1900) begin
      logic [7:0] offset = word[7:0];
      return offset <= 8'h20 || (offset >= 8'h40 && offset <= 8'h7C);
    end
    if (word >= 16'h2000 && word < 16'h2900) return 1;
    if (word == FAMILY_SELECT || (word >= FAMILY_COUNT && word < FAMILY_COUNT + 16'h40)) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] build_value();
    return {
      8'($clog2(GCL_DEPTH)),
      2'd0,
      6'(FRER_HISTORY),
      4'($clog2(METER_COUNT)),
      4'($clog2(STREAM_TABLE_SIZE)),
      4'(NUM_PORTS / 2),
      4'(NUM_PORTS)
    };
  endfunction

  function automatic void add_reg(logic [15:0] address, access_e access, logic [31:0] reset_value,
                                  logic [31:0] mask);
    info[address] = '{access : access, reset_value: reset_value, mask: mask};
  endfunction

  function automatic void build_map();
    info.delete();
    add_reg(ID, ACCESS_RO, 32'h4E54_0001, '0);
    add_reg(BUILD, ACCESS_RO, build_value(), '0);
    add_reg(STATUS, ACCESS_OTHER, 32'h0, '0);
    add_reg(SCRATCH, ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(IRQ_STATUS, ACCESS_OTHER, 32'h0, 32'hFFF);
    add_reg(IRQ_ENABLE, ACCESS_RW, 32'h0, 32'hFFF);
    add_reg(16'h0018, ACCESS_RW, 32'h3, 32'h3);
    add_reg(16'h001C, ACCESS_RW, 32'h1B48_EB58, 32'hFFFF_FFFF);
    add_reg(16'h0020, ACCESS_RW, 32'd61440, 32'h1_FFFF);
    add_reg(16'h0024, ACCESS_RW, 32'd4096, 32'h1_FFFF);
    add_reg(16'h0100, ACCESS_RW, 32'd2, 32'hFF);
    add_reg(16'h0104, ACCESS_RW, 32'h8F5C_28F6, 32'hFFFF_FFFF);
    add_reg(TIME_SET_NS, ACCESS_RW, 32'h0, 32'h3FFF_FFFF);
    add_reg(TIME_SET_SEC_LO, ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(TIME_SET_SEC_HI, ACCESS_RW, 32'h0, 32'hFFFF);
    add_reg(TIME_ADJUST_NS, ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    add_reg(TIME_CMD, ACCESS_OTHER, 32'h0, '0);
    add_reg(TIME_NS, ACCESS_OTHER, 32'h0, '0);
    add_reg(TIME_SEC_LO, ACCESS_OTHER, 32'h0, '0);
    add_reg(TIME_SEC_HI, ACCESS_OTHER, 32'h0, '0);
    add_reg(TXTS_INFO, ACCESS_OTHER, 32'h0, '0);
    add_reg(TXTS_NS, ACCESS_OTHER, 32'h0, '0);
    add_reg(TXTS_SEC_LO, ACCESS_OTHER, 32'h0, '0);
    add_reg(TXTS_SEC_HI, ACCESS_OTHER, 32'h0, '0);
    add_reg(TBL_CMD, ACCESS_OTHER, 32'h0, 32'h7F);
    add_reg(TBL_INDEX, ACCESS_RW, 32'h0, 32'hFFFF);
    add_reg(TBL_STATUS, ACCESS_OTHER, 32'h0, '0);
    for (int w = 0; w < 8; w++) begin
      add_reg(TBL_DATA0 + 16'(4 * w), ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
    end
    for (int p = 0; p <= HOST_PORT; p++) begin
      logic [15:0] base = 16'h1000 + 16'(p * 16'h100);
      if (port_present(p)) begin
        add_reg(base + 16'h00, ACCESS_RW, (p == HOST_PORT) ? 32'h007 : 32'h207, 32'h33F);
        add_reg(base + 16'h04, ACCESS_RW, 32'h001, 32'h7FFF);
        add_reg(base + 16'h08, ACCESS_RW, 32'd2000, 32'hFFF);
        add_reg(base + 16'h0C, ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
        add_reg(base + 16'h10, ACCESS_RW, 32'h0, 32'hFFFF_FFFF);
        add_reg(base + 16'h14, ACCESS_RW, 32'hFA_C688, 32'hFF_FFFF);
        add_reg(base + 16'h18, ACCESS_RW, 32'h0, 32'hFF);
        add_reg(base + 16'h1C, ACCESS_OTHER, 32'h0, '0);
        add_reg(base + 16'h20, ACCESS_RW, 32'd65536, 32'h1_FFFF);
        for (int c = 0; c < 8; c++) begin
          add_reg(base + 16'h40 + 16'(4 * c), ACCESS_RW, 32'h0, 32'h1_FFFF);
          add_reg(base + 16'h60 + 16'(4 * c), ACCESS_RW, 32'd65536, 32'h1_FFFF);
        end
      end else begin
        for (int offset = 0; offset < 8'h80; offset += 4) begin
          if (mapped(base + 16'(offset))) begin
            add_reg(base + 16'(offset), ACCESS_RO, 32'h0, '0);
          end
        end
      end
    end
  endfunction

  function automatic void reset_model();
    foreach (info[a]) model[a] = info[a].reset_value;
    for (int f = 0; f < FAMILY_NUM; f++) family_model[f].delete();
    for (int p = 0; p < MAX_DEST; p++) begin
      for (int n = 0; n < NUM_COUNTERS; n++) counter_model[p][n] = '0;
    end
    counter_snapshot.delete();
    high_expected = '0;
    txts_model_sec.delete();
    txts_model_ns.delete();
    txts_model_info.delete();
    txts_lost_count = 0;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] merged = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    end
    return merged;
  endfunction

  function automatic void fail(string text);
    $fatal(1, "cycle %0d: %s", cycle, text);
  endfunction

  // clock, cycle count, watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // behavioural time base: ns follows the cycle, and seconds carry the same low word
  int unsigned set_cycle;
  int unsigned adjust_cycle;
  ptp_time_t set_seen;
  logic [31:0] adjust_seen;

  assign time_ctl.now = '{sec: SEC_BASE | 48'(cycle), ns: cycle};

  always @(negedge clk) begin
    if (time_ctl.set) begin
      set_cycle <= cycle;
      set_seen  <= time_ctl.set_value;
    end
    if (time_ctl.adjust) begin
      adjust_cycle <= cycle;
      adjust_seen  <= time_ctl.adjust_ns;
    end
  end

  // behavioural table server
  typedef struct {
    tbl_id_e          table_id;
    tbl_op_e          op;
    logic [15:0]      index;
    logic [7:0][31:0] data;
  } tbl_req_t;

  tbl_req_t    tbl_requests           [$];
  int          tbl_delay;
  bit          tbl_running;
  tbl_req_t    tbl_current;
  int unsigned tbl_ready_percent = 40;

  bit          tbl_hold;

  typedef struct {
    tbl_status_e      status;
    logic [15:0]      index;
    logic [7:0][31:0] data;
  } tbl_rsp_t;

  function automatic tbl_rsp_t tbl_response(tbl_req_t request);
    tbl_rsp_t response;
    response.status = tbl_status_e'(request.op[1:0]);
    response.index  = request.index ^ 16'hA5A5;
    for (int w = 0; w < 8; w++) begin
      response.data[w] = request.data[w] + 32'h1111_1111 * w + 32'({request.table_id, request.op});
    end
    return response;
  endfunction

  function automatic void tbl_answer(tbl_req_t request);
    tbl_rsp_t response = tbl_response(request);
    tbl.rsp_valid  = 1'b1;
    tbl.rsp_status = response.status;
    tbl.rsp_index  = response.index;
    tbl.rsp_data   = response.data;
  endfunction

  initial begin
    tbl.req_ready  = 1'b0;
    tbl.rsp_valid  = 1'b0;
    tbl.rsp_status = TBL_OK;
    tbl.rsp_index  = '0;
    tbl.rsp_data   = '0;
    forever begin
      @(negedge clk);
      tbl.req_ready = 1'b0;
      tbl.rsp_valid = 1'b0;
      if (!rst_n) begin
        tbl_running = 0;
      end else if (tbl_running) begin
        if (tbl_delay == 0) begin
          tbl_answer(tbl_current);
          tbl_running = 0;
        end else begin
          tbl_delay--;
        end
      end else if (tbl.req_valid && !tbl_hold && $urandom_range(99) < tbl_ready_percent) begin
        tbl.req_ready = 1'b1;
        tbl_current   = '{tbl.req_table, tbl.req_op, tbl.req_index, tbl.req_data};
        tbl_requests.push_back(tbl_current);
        if ($urandom_range(3) == 0) begin
          tbl_answer(tbl_current);
        end else begin
          tbl_running = 1;
          tbl_delay   = $urandom_range(12);
        end
      end
    end
  end

  // counter events and the counter reads seen between the register file and the statistics
  initial begin
    events = '0;
    forever begin
      @(negedge clk);
      if (rst_n && cnt_rd.req_valid && cnt_rd.req_ready) begin
        automatic int p = int'(cnt_rd.req_index) / NUM_COUNTERS;
        automatic int n = int'(cnt_rd.req_index) % NUM_COUNTERS;
        counter_snapshot.push_back(clear_done ? counter_model[p][n] : 64'd0);
      end
      events = '0;
      if (rst_n && (events_on || bytes_flood || full_rate)) begin
        for (int p = 0; p < MAX_DEST; p++) begin
          if (!port_present(p)) continue;
          if (events_on) begin
            events[p].inc = PORT_CNT_NUM'($urandom) & PORT_CNT_NUM'($urandom);
            events[p].rx_bytes = 13'($urandom_range(BYTES_PER_EVENT_MAX));
            events[p].tx_bytes = 13'($urandom_range(BYTES_PER_EVENT_MAX));
          end
          if (full_rate) begin
            events[p].inc = '1;
            events[p].rx_bytes = 13'(BYTES_PER_EVENT_MAX - $urandom_range(1));
            events[p].tx_bytes = 13'(BYTES_PER_EVENT_MAX);
          end
          if (bytes_flood && p == 0) begin
            events[p].inc[CNT_RX_FRAMES] = 1'b1;
            events[p].rx_bytes = 13'(BYTES_PER_EVENT_MAX);
          end
          for (int n = 0; n < NUM_COUNTERS; n++) begin
            if (n == int'(CNT_RX_BYTES)) begin
              if (events[p].inc[CNT_RX_FRAMES]) counter_model[p][n] += 64'(events[p].rx_bytes);
            end else if (n == int'(CNT_TX_BYTES)) begin
              if (events[p].inc[CNT_TX_FRAMES]) counter_model[p][n] += 64'(events[p].tx_bytes);
            end else if (events[p].inc[n]) begin
              counter_model[p][n] += 64'd1;
            end
          end
        end
      end
    end
  end

  // counter families: a reference row for every row an event has touched, and the values the
  // watched row takes while a copy of it is requested
  logic [FAMILY_CNT_NUM-1:0][63:0] family_model[FAMILY_NUM][int];
  logic [FAMILY_CNT_NUM-1:0][63:0] family_history[$];
  int family_hot[FAMILY_NUM][FAMILY_HOT_ROWS];
  bit families_on;
  bit family_watching;
  int family_watch;
  int family_watch_row;

  function automatic int family_rows(int f);
    if (f == int'(FAMILY_FILTER)) return FILTER_COUNT;
    if (f == int'(FAMILY_METER)) return METER_COUNT;
    return FRER_COUNT;
  endfunction

  function automatic logic [FAMILY_CNT_NUM-1:0][63:0] family_value(int f, int row);
    if (!family_model[f].exists(row)) return '0;
    return family_model[f][row];
  endfunction

  initial begin
    family_ev = '0;
    forever begin
      @(negedge clk);
      family_ev = '0;
      if (rst_n && families_on) begin
        for (int f = 0; f < FAMILY_NUM; f++) begin
          logic [FAMILY_CNT_NUM-1:0][63:0] row_value;
          int row;
          if ($urandom_range(99) >= 80) continue;
          row = $urandom_range(2) != 0 ? family_hot[f][$urandom_range(FAMILY_HOT_ROWS - 1)]
              : $urandom_range(family_rows(f) - 1);
          family_ev[f].valid = 1'b1;
          family_ev[f].index = FAMILY_INDEX_W'(row);
          family_ev[f].inc = FAMILY_CNT_NUM'($urandom);
          family_ev[f].add_bytes = FAMILY_CNT_NUM'($urandom);
          family_ev[f].bytes = 13'($urandom);
          row_value = family_value(f, row);
          for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
            if (family_ev[f].inc[n]) begin
              row_value[n] += family_ev[f].add_bytes[n] ? 64'(family_ev[f].bytes) : 64'd1;
            end
          end
          family_model[f][row] = row_value;
          if (family_watching && family_watch == f && family_watch_row == row) begin
            family_history.push_back(row_value);
          end
        end
      end
    end
  end

  // transmit timestamp sources
  logic [7:0] txts_tag_next;

  function automatic void txts_drive(logic [MAX_PORTS-1:0] valid);
    txts.valid = valid;
    for (int k = 0; k < MAX_PORTS; k++) begin
      txts.tag[k] = txts_tag_next;
      txts.ts[k]  = '{sec: 48'($urandom) << 8 | 48'(k), ns: $urandom};
      if (valid[k]) begin
        if (txts_model_info.size() < TXTS_DEPTH) begin
          txts_model_info.push_back({4'(k), txts_tag_next});
          txts_model_sec.push_back(txts.ts[k].sec);
          txts_model_ns.push_back(txts.ts[k].ns);
        end else begin
          txts_lost_count++;
        end
        txts_tag_next++;
      end
    end
  endfunction

  // management port manager
  task automatic drive_aw(logic [15:0] address);
    axil.awvalid = 1'b1;
    axil.awaddr  = address;
    axil.awprot  = 3'($urandom);
    while (!axil.awready) @(negedge clk);
    @(negedge clk);
    axil.awvalid = 1'b0;
    axil.awaddr  = 16'($urandom);
  endtask

  task automatic drive_w(logic [31:0] data, logic [3:0] strb);
    axil.wvalid = 1'b1;
    axil.wdata  = data;
    axil.wstrb  = strb;
    while (!axil.wready) @(negedge clk);
    @(negedge clk);
    axil.wvalid = 1'b0;
    axil.wdata  = $urandom;
  endtask

  task automatic write_raw(logic [15:0] address, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp, input bit random_timing = 1);
    int aw_gap = 0;
    int w_gap = 0;
    if (random_timing) begin
      case ($urandom_range(
          3
      ))
        0: aw_gap = $urandom_range(1, 4);
        1: w_gap = $urandom_range(1, 4);
        default: ;
      endcase
    end
    fork
      begin
        repeat (aw_gap) @(negedge clk);
        drive_aw(address);
      end
      begin
        repeat (w_gap) @(negedge clk);
        drive_w(data, strb);
      end
      begin
        forever begin
          axil.bready = $urandom_range(99) < b_ready_percent;
          if (axil.bvalid && axil.bready) break;
          @(negedge clk);
        end
        resp = axil.bresp;
        @(negedge clk);
        axil.bready = 1'b0;
      end
    join
  endtask

  task automatic read_raw(logic [15:0] address, output logic [31:0] data, output logic [1:0] resp);
    axil.arvalid = 1'b1;
    axil.araddr  = address;
    axil.arprot  = 3'($urandom);
    while (!axil.arready) @(negedge clk);
    @(negedge clk);
    axil.arvalid = 1'b0;
    axil.araddr  = 16'($urandom);
    forever begin
      axil.rready = $urandom_range(99) < r_ready_percent;
      if (axil.rvalid && axil.rready) break;
      @(negedge clk);
    end
    data = axil.rdata;
    resp = axil.rresp;
    @(negedge clk);
    axil.rready = 1'b0;
  endtask

  // a second read address presented while the first read's data is held back
  task automatic read_pipelined(logic [15:0] first, logic [15:0] second, output logic [31:0] data1,
                                output logic [31:0] data2);
    axil.arvalid = 1'b1;
    axil.araddr  = first;
    while (!axil.arready) @(negedge clk);
    @(negedge clk);
    axil.araddr = second;
    axil.rready = 1'b0;
    repeat (6) @(negedge clk);
    axil.rready = 1'b1;
    while (!axil.rvalid) @(negedge clk);
    data1 = axil.rdata;
    @(negedge clk);
    axil.rready = 1'b0;
    while (!axil.arready) @(negedge clk);
    @(negedge clk);
    axil.arvalid = 1'b0;
    axil.rready  = 1'b1;
    while (!axil.rvalid) @(negedge clk);
    data2 = axil.rdata;
    @(negedge clk);
    axil.rready = 1'b0;
    num_checks += 2;
  endtask

  // model-checked accesses
  task automatic write_reg(logic [15:0] address, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [ 1:0] resp;
    logic [15:0] word = {address[15:2], 2'b00};
    write_raw(address, data, strb, resp);
    num_checks++;
    if (resp != (mapped(address) ? OKAY : SLVERR)) begin
      fail($sformatf("write %h: bresp %0d", address, resp));
    end
    if (info.exists(word)) begin
      if (info[word].access == ACCESS_RW) begin
        model[word] = merge(model[word], data, strb) & info[word].mask;
      end else if (word == IRQ_STATUS && strb[0]) begin
        model[word] &= ~(data & 32'hFFF);
      end
    end
  endtask

  task automatic read_reg(logic [15:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read_raw(address, data, resp);
    num_checks++;
    if (resp != (mapped(address) ? OKAY : SLVERR)) begin
      fail($sformatf("read %h: rresp %0d", address, resp));
    end
    if (!mapped(address) && data != '0) fail($sformatf("read %h unmapped: data %h", address, data));
  endtask

  task automatic expect_reg(logic [15:0] address, logic [31:0] expected);
    logic [31:0] data;
    read_reg(address, data);
    if (data != expected) begin
      fail($sformatf("read %h: %h, expected %h", address, data, expected));
    end
  endtask

  task automatic expect_model(logic [15:0] address);
    expect_reg(address, model[{address[15:2], 2'b00}]);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles = 3);
    rst_n = 1'b0;
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    axil.arvalid = 1'b0;
    axil.bready = 1'b0;
    axil.rready = 1'b0;
    txts.valid = '0;
    events_on = 0;
    bytes_flood = 0;
    full_rate = 0;
    families_on = 0;
    family_watching = 0;
    init_allowed = 1'b0;
    link_fault = '0;
    idle(cycles);
    reset_model();
  endtask

  // an access in the first cycle after reset: address, data and read request are presented in
  // the cycle rst_n rises and must be taken in that cycle
  task automatic first_cycle_access();
    logic [31:0] data;
    logic [31:0] value = $urandom;
    rst_n = 1'b1;
    axil.awvalid = 1'b1;
    axil.awaddr = SCRATCH;
    axil.wvalid = 1'b1;
    axil.wdata = value;
    axil.wstrb = 4'hF;
    axil.arvalid = 1'b1;
    axil.araddr = ID;
    axil.bready = 1'b1;
    axil.rready = 1'b1;
    @(negedge clk);
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.arvalid = 1'b0;
    if (axil.arready && !axil.rvalid) fail("read not taken in the first cycle");
    if (axil.awready || axil.wready) fail("write not taken in the first cycle");
    @(negedge clk);
    if (!axil.bvalid || axil.bresp != OKAY) fail("no write response in the third cycle");
    while (!axil.rvalid) @(negedge clk);
    if (axil.rdata != 32'h4E54_0001 || axil.rresp != OKAY) fail("first read of ID wrong");
    @(negedge clk);
    axil.bready = 1'b0;
    axil.rready = 1'b0;
    model[SCRATCH] = value;
    expect_reg(SCRATCH, value);
  endtask

  // a counter read checks the low word against the value at the fetch, then the latched high word
  task automatic counter_read(int p, int n);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] expected;
    logic [15:0] address = 16'h2000 + 16'(p * 16'h100 + n * 8);
    read_reg(address, low);
    if (port_present(p)) begin
      if (counter_snapshot.size() != 1) fail("counter read did not fetch exactly once");
      expected = counter_snapshot.pop_front();
    end else begin
      expected = '0;
    end
    if (low != expected[31:0]) begin
      fail($sformatf("counter %0d.%0d low %h, expected %h", p, n, low, expected[31:0]));
    end
    if ($urandom_range(3) == 0) expect_reg(SCRATCH, model[SCRATCH]);
    read_reg(address + 16'h4, high);
    if (high != expected[63:32]) begin
      fail($sformatf("counter %0d.%0d high %h, expected %h", p, n, high, expected[63:32]));
    end
    if (counter_snapshot.size() != 0) fail("high word read fetched the counter");
  endtask

  // reset values and access types of every mapped register, and SLVERR around them
  task automatic check_reset_values();
    logic [31:0] data;
    foreach (info[a]) begin
      if (a == STATUS || a == IRQ_STATUS || a == TIME_NS) continue;
      expect_reg(a, model[a]);
    end
    for (int p = 0; p < MAX_DEST; p++) begin
      for (int n = 0; n < NUM_COUNTERS; n++) counter_read(p, n);
    end
    for (int i = 0; i < 400; i++) begin
      logic [15:0] address = 16'($urandom);
      if (i < 20) address = 16'h0028 + 16'(i * 4);
      if (!mapped(address)) begin
        read_reg(address, data);
        write_reg(address, $urandom, 4'($urandom));
      end
    end
  endtask

  task automatic check_cfg();
    for (int p = 0; p < MAX_DEST; p++) begin
      port_cfg_t expected;
      logic [15:0] base = 16'h1000 + 16'(p * 16'h100);
      if (!port_present(p)) continue;
      expected = '0;
      {expected.trap_link_local, expected.trap_ptp} = model[base][9:8];
      expected.accept_types = model[base][5:4];
      {expected.ingress_filter, expected.learn_enable, expected.tx_enable, expected.rx_enable}
          = model[base][3:0];
      expected.pvid = model[base+4][11:0];
      expected.default_pcp = model[base+4][14:12];
      expected.max_frame = model[base+8][11:0];
      expected.rx_ts_offset = model[base+16'h0C];
      expected.tx_ts_offset = model[base+16'h10];
      expected.pcp_to_class = model[base+16'h14][23:0];
      expected.preemptable_classes = model[base+16'h18][7:0];
      expected.port_max_cells = model[base+16'h20][16:0];
      for (int c = 0; c < 8; c++) begin
        expected.class_min_cells[c] = model[base+16'h40+16'(4*c)][16:0];
        expected.class_max_cells[c] = model[base+16'h60+16'(4*c)][16:0];
      end
      if (cfg.port[p] != expected) fail($sformatf("cfg of port %0d differs from its registers", p));
    end
    if (cfg.fdb_learn_enable != model[16'h0018][0] || cfg.aging_enable != model[16'h0018][1]
        || cfg.aging_period != model[16'h001C] || cfg.pool_cells != model[16'h0020][16:0]
        || cfg.headroom_cells != model[16'h0024][16:0]) begin
      fail("global cfg differs from its registers");
    end
    if (time_ctl.inc_ns != model[16'h0100][7:0] || time_ctl.inc_frac != model[16'h0104]) begin
      fail("time increment differs from its registers");
    end
  endtask

  // random writes with random strobes to every register, then a full read-back
  task automatic access_types(int rounds);
    logic [15:0] addresses[$];
    foreach (info[a]) begin
      if (a != TIME_CMD && a != TBL_CMD && a != IRQ_STATUS) addresses.push_back(a);
    end
    for (int r = 0; r < rounds; r++) begin
      addresses.shuffle();
      foreach (addresses[i]) begin
        logic [31:0] data;
        case ($urandom_range(
            3
        ))
          0: data = '1;
          1: data = '0;
          default: data = $urandom;
        endcase
        write_reg(addresses[i] | 16'($urandom_range(3)), data, 4'($urandom));
        if ($urandom_range(3) == 0 && info[addresses[i]].access != ACCESS_OTHER) begin
          expect_model(addresses[i]);
        end
      end
      foreach (info[a]) begin
        if (info[a].access != ACCESS_OTHER) expect_model(a);
      end
      check_cfg();
    end
  endtask

  // reads and writes at once: one process writes scratch and port registers while another
  // reads registers that no write touches
  task automatic both_directions(int count);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          logic [15:0] address = (i % 2 == 0) ? SCRATCH : 16'h100C;
          write_reg(address, $urandom, 4'($urandom));
        end
      end
      begin
        for (int i = 0; i < count; i++) begin
          expect_reg((i % 2 == 0) ? ID : BUILD, (i % 2 == 0) ? 32'h4E54_0001 : build_value());
        end
      end
    join
    expect_model(SCRATCH);
    expect_model(16'h100C);
  endtask

  task automatic irq_check();
    logic [31:0] status_value;
    logic [31:0] enable_value;
    read_reg(IRQ_STATUS, status_value);
    read_reg(IRQ_ENABLE, enable_value);
    idle(1);
    if (irq != |(status_value & enable_value & 32'hFFF)) fail("irq differs from enabled status");
  endtask

  task automatic expect_irq_bits(logic [4:0] bits);
    logic [31:0] data;
    read_reg(IRQ_STATUS, data);
    if ((data & 32'(bits)) != 32'(bits)) fail($sformatf("IRQ_STATUS %h lacks %h", data, bits));
  endtask

  task automatic clear_irq(logic [4:0] bits);
    write_reg(IRQ_STATUS, 32'(bits));
  endtask

  // table commands
  task automatic tbl_wait_done(output logic [31:0] status_value);
    int guard = 0;
    do begin
      read_reg(TBL_STATUS, status_value);
      guard++;
      if (guard > 200) fail("table command never ends");
    end while (status_value[0]);
  endtask

  task automatic tbl_command(bit while_initializing);
    tbl_req_t issued;
    tbl_req_t seen;
    tbl_rsp_t expected;
    logic [31:0] status_value;
    logic [31:0] command_value;
    int requests_before = tbl_requests.size();
    issued.table_id = tbl_id_e'($urandom_range(1));
    issued.op = tbl_op_e'($urandom_range(5));
    issued.index = 16'($urandom);
    write_reg(TBL_INDEX, 32'(issued.index));
    for (int w = 0; w < 8; w++) begin
      issued.data[w] = $urandom;
      write_reg(TBL_DATA0 + 16'(4 * w), issued.data[w]);
    end
    clear_irq(5'b00100);
    tbl_hold = 1;
    write_reg(TBL_CMD, {1'b1, 24'($urandom), issued.op, 4'(issued.table_id)});
    read_reg(TBL_CMD, command_value);
    if (command_value != {1'b1, 24'd0, issued.op, 4'(issued.table_id)}) begin
      fail($sformatf("TBL_CMD reads %h while busy", command_value));
    end

    // a second start while busy is ignored, and data written meanwhile does not reach the command
    write_reg(TBL_DATA0, ~issued.data[0]);
    write_reg(TBL_INDEX, 32'(~issued.index));
    write_reg(TBL_CMD, {1'b1, 24'd0, 3'(~issued.op), 4'(~issued.table_id)});
    if (while_initializing) begin
      idle(100);
      if (tbl_requests.size() != requests_before) fail("table command ran before init_done");
      read_reg(TBL_STATUS, status_value);
      if (!status_value[0]) fail("table command not busy while held");
      init_allowed = 1'b1;
    end
    tbl_hold = 0;
    tbl_wait_done(status_value);
    if (tbl_requests.size() != requests_before + 1) fail("table server saw other than one command");
    seen = tbl_requests[$];
    if (seen.table_id != issued.table_id || seen.op != issued.op || seen.index != issued.index
        || seen.data != issued.data) begin
      fail("table command presented other than written");
    end
    expected = tbl_response(seen);
    if (status_value != {expected.index, 13'd0, expected.status, 1'b0}) begin
      fail($sformatf("TBL_STATUS %h after the command", status_value));
    end
    for (int w = 0; w < 8; w++) begin
      model[TBL_DATA0+16'(4*w)] = expected.data[w];
      expect_model(TBL_DATA0 + 16'(4 * w));
    end
    expect_reg(TBL_CMD, {25'd0, issued.op, 4'(issued.table_id)});
    expect_irq_bits(5'b00100);
  endtask

  // transmit timestamps
  task automatic txts_read_all();
    logic [31:0] data;
    logic [31:0] info_value;
    if (txts_model_info.size() != 0) begin
      read_pipelined(TXTS_INFO, TXTS_NS, info_value, data);
      if (info_value != {1'b1, 19'd0, txts_model_info.pop_front()})
        fail("pipelined TXTS_INFO read");
      if (data != txts_model_ns.pop_front()) fail("pipelined TXTS_NS read");
      void'(txts_model_sec.pop_front());
    end
    while (txts_model_info.size() != 0) begin
      expect_reg(TXTS_INFO, {1'b1, 19'd0, txts_model_info.pop_front()});
      expect_reg(TXTS_NS, txts_model_ns.pop_front());
      data = 32'(txts_model_sec[0]);
      expect_reg(TXTS_SEC_LO, data);
      expect_reg(TXTS_SEC_HI, 32'(txts_model_sec.pop_front() >> 32));
    end
    expect_reg(TXTS_INFO, 32'h0);
  endtask

  task automatic txts_test();
    // one cycle with several ports, then single arrivals, then past full
    clear_irq(5'b00011);
    @(negedge clk);
    txts_drive(8'b1010_0110 & MAX_PORTS'((1 << NUM_PORTS) - 1));
    @(negedge clk);
    txts_drive('0);
    idle(2);
    expect_irq_bits(5'b00001);
    txts_read_all();
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      txts_drive(MAX_PORTS'($urandom) & MAX_PORTS'((1 << NUM_PORTS) - 1));
    end
    @(negedge clk);
    txts_drive(MAX_PORTS'((1 << NUM_PORTS) - 1));
    @(negedge clk);
    txts_drive(MAX_PORTS'((1 << NUM_PORTS) - 1));
    @(negedge clk);
    txts_drive('0);
    idle(2);
    if (txts_lost_count == 0) fail("timestamp test did not overflow");
    expect_irq_bits(5'b00011);
    txts_read_all();
    clear_irq(5'b00011);
    idle(2);
    begin
      logic [31:0] data;
      read_reg(IRQ_STATUS, data);
      if (data[1:0] != 2'b00) fail("timestamp interrupt bits not cleared");
    end
    txts_lost_count = 0;
  endtask

  // time control
  task automatic time_test();
    logic [31:0] ns_value;
    logic [31:0] data;
    int unsigned write_cycle;
    write_reg(TIME_SET_NS, 32'h3ABC_DEF1);
    write_reg(TIME_SET_SEC_LO, 32'h1234_5678);
    write_reg(TIME_SET_SEC_HI, 32'h0000_9ABC);
    write_reg(TIME_ADJUST_NS, 32'hFFFF_FF00);

    // both channels in one cycle with the response taken at once: the write is performed in the
    // next cycle and the pulse comes in the one after
    b_ready_percent = 100;
    for (int command = 1; command <= 3; command++) begin
      logic [1:0] resp;
      set_cycle = 0;
      adjust_cycle = 0;
      @(negedge clk);
      write_cycle = cycle;
      write_raw(TIME_CMD, 32'(command), 4'h1, resp, 0);
      idle(2);
      if (command[0] && set_cycle != write_cycle + 2) begin
        fail($sformatf("set pulse in cycle %0d for a write in %0d", set_cycle, write_cycle));
      end
      if (command[1] && adjust_cycle != write_cycle + 2) begin
        fail($sformatf("adjust pulse in cycle %0d for a write in %0d", adjust_cycle, write_cycle));
      end
      if (!command[0] && set_cycle != 0) fail("set pulse without the set bit");
      if (!command[1] && adjust_cycle != 0) fail("adjust pulse without the adjust bit");
    end
    if (set_seen != '{sec: 48'h9ABC_1234_5678, ns: 32'h3ABC_DEF1}) fail("set value wrong");
    if (adjust_seen != 32'hFFFF_FF00) fail("adjust value wrong");
    expect_reg(TIME_CMD, 32'h0);

    // TIME_NS latches the seconds of the same instant
    for (int i = 0; i < 5; i++) begin
      int unsigned start_cycle = cycle;
      read_reg(TIME_NS, ns_value);
      if (ns_value < start_cycle || ns_value > cycle) fail("TIME_NS outside the read");
      idle($urandom_range(5));
      expect_reg(TIME_SEC_LO, ns_value);
      expect_reg(TIME_SEC_HI, 32'(SEC_BASE >> 32));
      read_reg(TIME_SEC_LO, data);
    end
  endtask

  task automatic counter_test(int reads);
    events_on = 1;
    for (int i = 0; i < reads; i++) begin
      counter_read($urandom_range(HOST_PORT), $urandom_range(NUM_COUNTERS - 1));
    end
    events_on = 0;
    idle(400);
    for (int p = 0; p < MAX_DEST; p++) begin
      for (int n = 0; n < NUM_COUNTERS; n++) counter_read(p, n);
    end
  endtask

  // every counter of every port counts in every cycle while counters are read back to back, so
  // reads often meet the sweep's read-modify-write of the same row
  task automatic counter_hammer(int reads);
    full_rate = 1;
    for (int i = 0; i < reads; i++) begin
      int p;
      do p = $urandom_range(HOST_PORT); while (!port_present(p));
      counter_read(p, $urandom_range(NUM_COUNTERS - 1));
    end
    full_rate = 0;
  endtask

  // Counting to near 2^32 takes 524,000 cycles, so the counter is loaded into its RAM row in the
  // cycle after the sweep has written the row back while no event counts, and the next visit of
  // the sweep starts from the new value.
  localparam logic [63:0] CARRY_START = 64'h0_FEF0_0000;
  localparam int CARRY_ROW = int'(CNT_RX_BYTES);

  task automatic counter_load_near_carry();
    idle(4);
    while (!(stats.ram_write_enable && int'(stats.ram_write_addr) == CARRY_ROW)) @(negedge clk);
    @(negedge clk);
    stats.u_ram.g_tiles.g_row[0].g_column[0].u_tile.mem[CARRY_ROW] = CARRY_START;
    counter_model[0][CNT_RX_BYTES] = CARRY_START;
  endtask

  // drive RX_BYTES of port 0 past 2^32 while reading it, so the high word changes under reads
  task automatic counter_carry_test();
    int reads = 0;
    counter_load_near_carry();
    bytes_flood = 1;
    while (counter_model[0][CNT_RX_BYTES] < 64'h0_FF00_0000) idle(1000);
    while (counter_model[0][CNT_RX_BYTES] < 64'h1_0040_0000) begin
      counter_read(0, int'(CNT_RX_BYTES));
      reads++;
    end
    bytes_flood = 0;
    idle(400);
    counter_read(0, int'(CNT_RX_BYTES));
    counter_read(0, int'(CNT_RX_FRAMES));
    if (reads < 10) fail("too few reads across the carry");
  endtask

  // a row copy must equal the row at one point between the select write and its answer
  task automatic family_read(int f, int row);
    logic [1:0] resp;
    logic [31:0] select;
    logic [FAMILY_CNT_NUM-1:0][63:0] copy;
    bit found;
    select = {14'd0, 2'(f), 3'd0, 13'(row)};
    family_history.delete();
    family_history.push_back(family_value(f, row));
    family_watch = f;
    family_watch_row = row;
    family_watching = 1;
    write_raw(FAMILY_SELECT, select, 4'hF, resp);
    family_watching = 0;
    num_checks++;
    if (resp != OKAY) fail($sformatf("family select %h: bresp %0d", select, resp));
    for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
      read_reg(FAMILY_COUNT + 16'(8 * n), copy[n][31:0]);
      read_reg(FAMILY_COUNT + 16'(8 * n + 4), copy[n][63:32]);
    end
    found = 0;
    foreach (family_history[k]) found |= copy == family_history[k];
    if (!found) begin
      fail($sformatf("family %0d row %0d: copy %h matches no value of the row, last %h", f, row,
                     copy, family_history[$]));
    end
    expect_reg(FAMILY_SELECT, select);
  endtask

  task automatic family_test(int reads);
    logic [1:0] resp;
    for (int f = 0; f < FAMILY_NUM; f++) begin
      family_hot[f][0] = 0;
      family_hot[f][1] = family_rows(f) - 1;
      for (int k = 2; k < FAMILY_HOT_ROWS; k++) family_hot[f][k] = $urandom_range(family_rows(f) - 1);
    end
    families_on = 1;
    for (int i = 0; i < reads; i++) begin
      int f = $urandom_range(FAMILY_NUM - 1);
      int row = $urandom_range(1) != 0 ? family_hot[f][$urandom_range(FAMILY_HOT_ROWS - 1)]
          : $urandom_range(family_rows(f) - 1);
      family_read(f, row);
      if ($urandom_range(7) == 0) begin
        // a row past the family's end is refused and leaves the copy alone
        write_raw(FAMILY_SELECT, {14'd0, 2'(f), 16'(family_rows(f) + $urandom_range(100))}, 4'hF,
                  resp);
        num_checks++;
        if (resp != SLVERR) fail($sformatf("family %0d select past its rows: bresp %0d", f, resp));
      end
    end
    families_on = 0;
    idle(8);
    for (int f = 0; f < FAMILY_NUM; f++) begin
      for (int k = 0; k < FAMILY_HOT_ROWS; k++) family_read(f, family_hot[f][k]);
    end
  endtask

  // interrupt sources and write-one-to-clear
  task automatic irq_test();
    logic [31:0] data;
    write_reg(IRQ_ENABLE, 32'h1F);
    clear_irq(5'h1F);
    idle(2);
    expect_reg(IRQ_STATUS, 32'h0);
    if (irq) fail("irq with no status");
    link_fault[0] = 1'b1;
    idle(3);
    expect_irq_bits(5'b01000);
    expect_reg(16'h101C, 32'h1);
    if (!irq) fail("irq low with link fault status enabled");
    write_reg(IRQ_ENABLE, 32'h17);
    idle(2);
    irq_check();
    if (irq) fail("irq high with its source disabled");
    write_reg(IRQ_STATUS, 32'h08, 4'h0);
    expect_irq_bits(5'b01000);

    // a link fault change in the cycle the bit is cleared leaves it set
    begin
      logic [1:0] resp;
      fork
        write_raw(IRQ_STATUS, 32'h08, 4'h1, resp, 0);
        begin
          @(negedge clk);
          link_fault[1] = 1'b1;
        end
      join
      idle(2);
      expect_irq_bits(5'b01000);
      link_fault[1] = 1'b0;
      idle(3);
    end
    clear_irq(5'b01000);
    expect_reg(IRQ_STATUS, 32'h0);
    link_fault[0] = 1'b0;
    link_fault[HOST_PORT] = 1'b1;
    idle(3);
    expect_irq_bits(5'b01000);
    expect_reg(16'h181C, 32'h1);
    link_fault[HOST_PORT] = 1'b0;
    idle(3);
    clear_irq(5'h1F);
    read_reg(IRQ_STATUS, data);
    if (data != 32'h0) fail($sformatf("IRQ_STATUS %h after clearing", data));
    write_reg(IRQ_ENABLE, 32'h1F);
    irq_check();
  endtask

  // reset in the middle of traffic: transfers, counter events and timestamps all running
  task automatic reset_in_traffic();
    events_on = 1;
    tbl_hold  = 1;
    write_reg(TBL_CMD, {1'b1, 31'h0});
    fork
      forever write_reg(16'h1000 + 16'($urandom_range(8) * 16'h100) + 16'h14, $urandom);
      forever begin
        logic [31:0] data;
        read_reg(16'h2000 + 16'($urandom_range(HOST_PORT) * 16'h100), data);
      end
      forever begin
        @(negedge clk);
        txts_drive(MAX_PORTS'($urandom) & MAX_PORTS'((1 << NUM_PORTS) - 1));
      end
    join_none
    idle($urandom_range(300, 600));
    disable fork;
    tbl_hold = 0;
    apply_reset(2);
    first_cycle_access();
  endtask

  initial begin
    cycle = 0;
    axil.awaddr = '0;
    axil.awprot = '0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.araddr = '0;
    axil.arprot = '0;
    txts.tag = '0;
    txts.ts = '0;
    txts_tag_next = '0;
    build_map();
    apply_reset();
    first_cycle_access();

    // counters and table commands wait for initialization
    check_reset_values();
    expect_reg(STATUS, 32'h0);
    tbl_command(1);
    idle(4);
    expect_reg(STATUS, 32'h1);
    expect_irq_bits(5'b10100);

    access_types(2);
    b_ready_percent = 40;
    r_ready_percent = 40;
    access_types(1);
    both_directions(60);
    b_ready_percent = 100;
    r_ready_percent = 100;
    for (int i = 0; i < 6; i++) tbl_command(0);
    tbl_ready_percent = 100;
    for (int i = 0; i < 4; i++) tbl_command(0);
    txts_test();
    time_test();
    irq_test();
    b_ready_percent = 60;
    r_ready_percent = 60;
    counter_test(150);
    b_ready_percent = 100;
    r_ready_percent = 100;
    counter_hammer(3000);
    counter_carry_test();
    family_test(300);

    reset_in_traffic();
    check_reset_values();
    init_allowed = 1'b1;
    idle(4);
    expect_reg(STATUS, 32'h1);
    access_types(1);
    counter_test(40);
    family_test(40);
    tbl_command(0);

    $display("tb_nt_regs: %0d ports, %0d checked accesses, %0d cycles", NUM_PORTS, num_checks,
             cycle);
    $finish;
  end

endmodule
