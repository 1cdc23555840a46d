module tb_nt_port;
  import nt_pkg::*;
  import nt_mm_pkg::*;

  import "DPI-C" function int unsigned tb_crc32_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int FAULT_CLEAR_CYCLES = 130;
  localparam longint NS_PER_SEC = 1_000_000_000;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    CORRUPT_NONE,
    CORRUPT_PREAMBLE,
    CORRUPT_SFD,
    CORRUPT_ERROR_CHAR,
    CORRUPT_IDLE_INSIDE,
    CORRUPT_NO_TERMINATE,
    CORRUPT_FCS,
    CORRUPT_PREAMBLE_AND_ERROR,
    CORRUPT_FCS_AND_ERROR
  } corrupt_e;

  class rx_expect;
    int      id;
    bytes_t  data;
    rx_err_e err;
    int      length;
    int      lane;
    bit      cut;
    int      cut_words;
    bit      check_data;
    bit      loopback;
  endclass

  class tx_frame;
    int     id;
    bytes_t data;
    bit     ts_request;
    byte    ts_tag;
    int     underrun_beat;
    int     err_beat;
    bit     preempt;
    bit     matched;
    int     offer_delay;
    longint offer_cycle;
  endclass

  logic                clk;
  logic                rst_n;
  logic                init_done;
  logic         [63:0] gmii_rxd;
  logic         [ 7:0] gmii_rxc;
  logic         [63:0] gmii_txd;
  logic         [ 7:0] gmii_txc;
  logic         [63:0] drive_rxd;
  logic         [ 7:0] drive_rxc;
  logic                loopback;
  port_cfg_t           cfg;
  logic                tx_ts_valid;
  logic         [ 7:0] tx_ts_tag;
  ptp_time_t           tx_ts;
  logic                link_fault;
  port_cnt_ev_t        cnt_ev;

  nt_time_if time_now ();
  nt_rx_if rx_express ();
  nt_rx_if rx_preempt ();
  nt_stream_if tx_express ();
  nt_stream_if tx_preempt ();
  assign tx_express.start_ok = 1'b1;
  assign tx_preempt.start_ok = 1'b1;

  // merge sublayer registers, left idle here
  nt_reg_bus_if mm_bus ();
  assign mm_bus.wr_valid = 1'b0;
  assign mm_bus.wr_addr = '0;
  assign mm_bus.wr_data = '0;
  assign mm_bus.wr_strb = '0;
  assign mm_bus.rd_valid = 1'b0;
  assign mm_bus.rd_addr = '0;
  logic mm_verify_changed;
  nt_mm_pkg::preempt_state_t preempt_state;

  nt_port #(
      .PORT_INDEX(0)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .gmii_rxd   (gmii_rxd),
      .gmii_rxc   (gmii_rxc),
      .gmii_txd   (gmii_txd),
      .gmii_txc   (gmii_txc),
      .time_in    (time_now.sink),
      .cfg        (cfg),
      .rx_express (rx_express.source),
      .rx_preempt (rx_preempt.source),
      .tx_express (tx_express.sink),
      .tx_preempt (tx_preempt.sink),
      .tx_ts_valid(tx_ts_valid),
      .tx_ts_tag  (tx_ts_tag),
      .tx_ts      (tx_ts),
      .link_fault (link_fault),
      .hold_request(1'b0),
      .preempt_state(preempt_state),
      .mm_bus     (mm_bus.device),
      .mm_verify_changed(mm_verify_changed),
      .cnt_ev     (cnt_ev)
  );

  nt_mac_bind binds ();

  // clock, cycle count and time
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // the time sweeps the whole nanosecond range every 4,096 cycles, so offsets carry often
  function automatic ptp_time_t time_at(input longint at_cycle);
    ptp_time_t value;
    value.sec = 48'(at_cycle >> 12) + 48'd7;
    value.ns  = 32'((at_cycle & 4095) * 244_140);
    return value;
  endfunction

  assign time_now.now = time_at(cycle);

  // the elapsed count steps by an odd amount, so it wraps every 4,096 cycles
  function automatic elapsed_t elapsed_at(input longint at_cycle);
    elapsed_t value;
    value.ns   = 32'(at_cycle * 1_048_573);
    value.frac = 16'(at_cycle * 40_503);
    return value;
  endfunction

  assign time_now.elapsed = elapsed_at(cycle);
  assign time_now.elapsed_ahead = elapsed_at(cycle + longint'(ELAPSED_LEAD));

  function automatic ptp_time_t stamp_of(input longint at_cycle, input logic [31:0] offset);
    ptp_time_t base;
    ptp_time_t value;
    longint    total;
    base = time_at(at_cycle);
    total = longint'(base.sec) * NS_PER_SEC + longint'(base.ns) + longint'(signed'(offset));
    value.sec = 48'(total / NS_PER_SEC);
    value.ns = 32'(total % NS_PER_SEC);
    return value;
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= 100) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit [31:0] fcs_of(input bytes_t data);
    int unsigned crc;
    crc = 0;
    foreach (data[i]) crc = tb_crc32_byte(crc, data[i]);
    return crc;
  endfunction

  function automatic bit bytes_equal(input bytes_t left, input bytes_t right);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[i]) if (left[i] != right[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bytes_t random_bytes(input int length);
    bytes_t data;
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
    return data;
  endfunction

  // counters
  int unsigned count           [PORT_CNT_NUM];
  longint      rx_bytes_total;
  longint      tx_bytes_total;
  int unsigned expect_count    [PORT_CNT_NUM];
  longint      expect_rx_bytes;
  longint      expect_tx_bytes;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < PORT_CNT_NUM; n++) if (cnt_ev.inc[n]) count[n]++;
      if (cnt_ev.inc[CNT_RX_FRAMES]) rx_bytes_total += longint'(cnt_ev.rx_bytes);
      if (cnt_ev.inc[CNT_TX_FRAMES]) tx_bytes_total += longint'(cnt_ev.tx_bytes);
    end
  end

  task automatic check_counters(input string phase);
    for (int n = 0; n < PORT_CNT_NUM; n++) begin
      if (count[n] != expect_count[n]) begin
        fail($sformatf("%s: counter %0d is %0d, expected %0d", phase, n, count[n], expect_count[n]
             ));
      end
    end
    if (rx_bytes_total != expect_rx_bytes) begin
      fail($sformatf("%s: RX_BYTES %0d, expected %0d", phase, rx_bytes_total, expect_rx_bytes));
    end
    if (tx_bytes_total != expect_tx_bytes) begin
      fail($sformatf("%s: TX_BYTES %0d, expected %0d", phase, tx_bytes_total, expect_tx_bytes));
    end
  endtask

  // receive line: bytes are laid out, then packed into words that the driver plays
  byte unsigned        line_data       [$];
  bit                  line_ctrl       [$];
  int                  line_start      [$];
  int                  line_end        [$];
  logic         [63:0] word_data       [$];
  logic         [ 7:0] word_ctrl       [$];
  int                  word_start      [$];
  int                  word_end        [$];
  longint              start_cycle     [int];
  longint              end_cycle       [int];
  int                  next_id;
  rx_expect            rx_expected     [$];
  longint              last_fault_word;
  int                  init_with_start;
  bit                  init_late;
  bit                  init_drop;

  function automatic void line_push(input byte unsigned value, input bit ctrl, input int start_id,
                                    input int end_id);
    line_data.push_back(value);
    line_ctrl.push_back(ctrl);
    line_start.push_back(start_id);
    line_end.push_back(end_id);
  endfunction

  function automatic void line_idle(input int bytes);
    for (int i = 0; i < bytes; i++) line_push(CHAR_IDLE, 1'b1, -1, -1);
  endfunction

  function automatic void line_align(input int lane);
    while (line_data.size() % 8 != lane) line_idle(1);
  endfunction

  function automatic void line_flush();
    line_align(0);
    while (line_data.size() != 0) begin
      logic [63:0] data;
      logic [ 7:0] ctrl;
      int          start_id;
      int          end_id;
      start_id = -1;
      end_id   = -1;
      for (int lane = 0; lane < 8; lane++) begin
        data[8*lane+:8] = line_data.pop_front();
        ctrl[lane] = line_ctrl.pop_front();
        if (line_start[0] >= 0) start_id = line_start[0];
        if (line_end[0] >= 0) end_id = line_end[0];
        void'(line_start.pop_front());
        void'(line_end.pop_front());
      end
      word_data.push_back(data);
      word_ctrl.push_back(ctrl);
      word_start.push_back(start_id);
      word_end.push_back(end_id);
    end
  endfunction

  function automatic void line_fault_words(input int words, input byte unsigned kind);
    line_flush();
    for (int i = 0; i < words; i++) begin
      word_data.push_back({2{kind, 8'h00, 8'h00, CHAR_SEQUENCE}});
      word_ctrl.push_back(8'h11);
      word_start.push_back(-1);
      word_end.push_back(-1);
    end
  endfunction

  // One frame on the receive line and its expected delivery. payload runs from the destination
  // address to the end of the data; the FCS is added here.
  function automatic void rx_frame(input bytes_t payload, input int lane, input int gap,
                                   input corrupt_e corrupt, input int max_frame,
                                   input bit expect_frame = 1'b1);
    rx_expect        expected;
    bytes_t          frame;
    bit       [31:0] fcs;
    int              id;
    int              end_position;
    int              total;
    int              full_words;
    bit              preamble_bad;
    bit              code_bad;

    id = next_id++;
    frame = payload;
    fcs = fcs_of(payload);
    if (corrupt inside {CORRUPT_FCS, CORRUPT_FCS_AND_ERROR}) fcs = ~fcs;
    for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);

    line_align(lane);
    line_push(CHAR_START, 1'b1, id, -1);
    for (int i = 0; i < 6; i++) begin
      if ((corrupt == CORRUPT_PREAMBLE || corrupt == CORRUPT_PREAMBLE_AND_ERROR) && i == 2) begin
        line_push(8'h54, 1'b0, -1, -1);
      end else begin
        line_push(PREAMBLE_BYTE, 1'b0, -1, -1);
      end
    end
    line_push(corrupt == CORRUPT_SFD ? 8'hD4 : SFD, 1'b0, -1, -1);

    // the ending character is the terminate, or the control character that replaces it
    end_position = frame.size();
    if (corrupt == CORRUPT_IDLE_INSIDE) end_position = $urandom_range(0, frame.size() - 1);
    foreach (frame[i]) begin
      if (i == end_position) begin
        line_push(CHAR_IDLE, 1'b1, -1, id);
      end else if (corrupt inside {CORRUPT_ERROR_CHAR, CORRUPT_PREAMBLE_AND_ERROR,
                                   CORRUPT_FCS_AND_ERROR} && i == frame.size() / 2) begin
        line_push(CHAR_ERROR, 1'b1, -1, -1);
      end else begin
        line_push(frame[i], 1'b0, -1, -1);
      end
    end
    if (end_position == frame.size()) begin
      line_push(corrupt == CORRUPT_NO_TERMINATE ? CHAR_START : CHAR_TERMINATE, 1'b1, -1, id);
    end
    line_idle(gap - 1);

    if (!expect_frame) return;

    // expected result, by the precedence of the receive errors
    total = end_position;
    preamble_bad = corrupt inside {CORRUPT_PREAMBLE, CORRUPT_SFD, CORRUPT_PREAMBLE_AND_ERROR};
    code_bad = corrupt inside {CORRUPT_ERROR_CHAR, CORRUPT_IDLE_INSIDE, CORRUPT_NO_TERMINATE,
                               CORRUPT_PREAMBLE_AND_ERROR, CORRUPT_FCS_AND_ERROR};
    full_words = lane == 0 ? total / 8 : (total + 4) / 8 - 1;
    expected = new();
    expected.id = id;
    expected.lane = lane;
    expected.cut = 1'b0;
    expected.check_data = !code_bad;
    expected.loopback = 1'b0;
    if (max_frame / 8 + 1 <= full_words) begin
      // errors after the cut are never seen
      if (corrupt == CORRUPT_NO_TERMINATE) code_bad = 1'b0;
      expected.cut = 1'b1;
      expected.cut_words = max_frame / 8 + 1;
      expected.length = 8 * expected.cut_words;
      for (int i = 0; i < expected.length; i++) expected.data.push_back(frame[i]);
    end else if (total <= 4) begin
      expected.length = 1;
      expected.data.push_back(8'h00);
      expected.check_data = 1'b0;
    end else begin
      expected.length = total - 4;
      for (int i = 0; i < total - 4; i++) expected.data.push_back(frame[i]);
    end
    if (preamble_bad) expected.err = RX_PREAMBLE;
    else if (code_bad) expected.err = RX_CODE;
    else if (total > max_frame) expected.err = RX_OVERSIZE;
    else if (total < MIN_FRAME) expected.err = RX_RUNT;
    else if (corrupt == CORRUPT_FCS) expected.err = RX_FCS;
    else expected.err = RX_OK;
    rx_expected.push_back(expected);

    unique case (expected.err)
      RX_OK: begin
        expect_count[CNT_RX_FRAMES]++;
        expect_rx_bytes += longint'(total);
      end
      RX_FCS: expect_count[CNT_RX_FCS_ERR]++;
      RX_RUNT: expect_count[CNT_RX_RUNT]++;
      RX_OVERSIZE: expect_count[CNT_RX_OVERSIZE]++;
      RX_CODE: expect_count[CNT_RX_CODE_ERR]++;
      default: expect_count[CNT_RX_PREAMBLE]++;
    endcase
  endfunction

  // a frame dropped with an error, which the channel sees as one errored byte
  function automatic void expect_error_frame(input int id, input int lane, input rx_err_e err,
                                             input port_cnt_e counter);
    rx_expect expected;
    expected = new();
    expected.id = id;
    expected.lane = lane;
    expected.cut = 1'b0;
    expected.length = 1;
    expected.err = err;
    expected.check_data = 1'b0;
    expected.loopback = 1'b0;
    expected.data.push_back(8'h00);
    rx_expected.push_back(expected);
    expect_count[counter]++;
  endfunction

  // a start followed by a control character inside the preamble
  function automatic void rx_cut_preamble(input int lane, input int at, input int max_frame,
                                          input byte unsigned ending = CHAR_TERMINATE);
    int id;
    id = next_id++;
    line_align(lane);
    line_push(CHAR_START, 1'b1, id, -1);
    for (int i = 0; i < at; i++) line_push(PREAMBLE_BYTE, 1'b0, -1, -1);
    line_push(ending, 1'b1, -1, id);
    line_idle(7);
    expect_error_frame(id, lane, RX_PREAMBLE, CNT_RX_PREAMBLE);
    if (max_frame < 0) fail("bad maximum");
  endfunction

  // a terminate within the first four bytes after the SFD, which leaves no FCS
  function automatic void rx_cut_after_sfd(input int lane, input int count);
    int id;
    id = next_id++;
    line_align(lane);
    line_push(CHAR_START, 1'b1, id, -1);
    for (int i = 0; i < 6; i++) line_push(PREAMBLE_BYTE, 1'b0, -1, -1);
    line_push(SFD, 1'b0, -1, -1);
    for (int i = 0; i < count; i++) line_push(8'($urandom()), 1'b0, -1, -1);
    line_push(CHAR_TERMINATE, 1'b1, -1, id);
    line_idle(7);
    expect_error_frame(id, lane, RX_RUNT, CNT_RX_RUNT);
  endfunction

  // receive driver
  always @(posedge clk) begin
    if (init_drop) begin
      init_done <= 1'b0;
      init_drop = 1'b0;
    end
    if (init_late) begin
      init_done <= 1'b1;
      init_late = 1'b0;
    end
    if (word_data.size() != 0 && !loopback) begin
      if (word_ctrl[0] == 8'h11) last_fault_word = cycle + 1;
      drive_rxd <= word_data.pop_front();
      drive_rxc <= word_ctrl.pop_front();
      if (word_start[0] >= 0) start_cycle[word_start[0]] = cycle + 1;
      if (word_start[0] >= 0 && init_with_start == 1) init_done <= 1'b1;
      if (word_start[0] >= 0 && init_with_start == 2) init_late = 1'b1;
      if (word_start[0] >= 0) init_with_start = 0;
      if (word_end[0] >= 0) end_cycle[word_end[0]] = cycle + 1;
      void'(word_start.pop_front());
      void'(word_end.pop_front());
    end else begin
      drive_rxd <= {8{CHAR_IDLE}};
      drive_rxc <= 8'hFF;
    end
  end

  assign gmii_rxd = loopback ? gmii_txd : drive_rxd;
  assign gmii_rxc = loopback ? gmii_txc : drive_rxc;

  // receive monitor
  bytes_t      rx_data;
  longint      rx_sop_cycle;
  ptp_time_t   rx_sop_ts;
  elapsed_t    rx_sop_elapsed;
  int unsigned rx_frames_seen;
  int unsigned rx_elapsed_low;
  int unsigned rx_elapsed_high;
  longint      line_start_cycles[$];
  longint      line_end_cycles  [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_preempt.valid) fail("preemptable receive MAC delivered a beat");
      if (rx_express.valid) begin
        if (rx_express.sop) begin
          rx_data = {};
          rx_sop_cycle = cycle;
          rx_sop_ts = rx_express.ts;
          rx_sop_elapsed = rx_express.elapsed;
        end
        for (int lane = 0; lane < 8; lane++) begin
          if (rx_express.keep[lane]) rx_data.push_back(rx_express.data[8*lane+:8]);
        end
        if (rx_express.eop) rx_check_frame();
      end
    end
  end

  function automatic void rx_check_frame();
    rx_expect expected;
    longint eop_expected;
    longint frame_start;
    ptp_time_t ts_expected;
    elapsed_t elapsed_expected;
    rx_frames_seen++;
    if (rx_expected.size() == 0) begin
      fail("unexpected receive frame");
      return;
    end
    expected = rx_expected.pop_front();
    if (expected.loopback) begin
      frame_start  = line_start_cycles.pop_front();
      eop_expected = line_end_cycles.pop_front() + 3;
    end else begin
      frame_start = start_cycle[expected.id];
      if (expected.cut) begin
        int cut_cycles;
        cut_cycles   = (expected.lane == 4 ? 4 : 3) + expected.cut_words;
        eop_expected = frame_start + longint'(cut_cycles);
      end else begin
        eop_expected = end_cycle[expected.id] + 3;
      end
      start_cycle.delete(expected.id);
      end_cycle.delete(expected.id);
    end
    if (rx_express.status.err != expected.err) begin
      fail($sformatf(
           "frame %0d: error %s, expected %s",
           expected.id,
           rx_express.status.err.name(),
           expected.err.name()
           ));
    end
    if (expected.length >= 0 && (32'(rx_express.status.length) != expected.length
                                 || rx_data.size() != expected.length)) begin
      fail($sformatf(
           "frame %0d: length %0d with %0d bytes, expected %0d",
           expected.id,
           rx_express.status.length,
           rx_data.size(),
           expected.length
           ));
    end else if (expected.check_data && !bytes_equal(rx_data, expected.data)) begin
      fail($sformatf("frame %0d: data differs", expected.id));
    end
    if (cycle != eop_expected) begin
      fail($sformatf("frame %0d: eop in cycle %0d, expected %0d", expected.id, cycle, eop_expected
           ));
    end
    ts_expected = stamp_of(frame_start, cfg.rx_ts_offset);
    if (rx_sop_ts != ts_expected) begin
      fail($sformatf(
           "frame %0d: ingress timestamp %0d.%09d, expected %0d.%09d",
           expected.id,
           rx_sop_ts.sec,
           rx_sop_ts.ns,
           ts_expected.sec,
           ts_expected.ns
           ));
    end
    elapsed_expected = elapsed_at(frame_start);
    elapsed_expected.ns = elapsed_expected.ns + cfg.rx_ts_offset;
    if (rx_sop_elapsed !== elapsed_expected) begin
      fail($sformatf(
           "frame %0d: ingress elapsed %h, expected %h",
           expected.id,
           rx_sop_elapsed,
           elapsed_expected
           ));
    end
    if (cfg.rx_ts_offset[31:30] == 2'b10) rx_elapsed_low++;
    if (cfg.rx_ts_offset[31:30] == 2'b01) rx_elapsed_high++;
  endfunction

  // transmit sources
  tx_frame tx_queue       [2] [$];
  tx_frame tx_pending     [2] [$];
  tx_frame tx_current     [2];
  int      tx_beat        [2];
  bit      tx_stalled     [2];
  longint  sop_taken_cycle[$];
  longint  tx_last_eop;
  int      offer_delays   [$];
  longint  offer_waits    [$];

  function automatic void tx_submit(input bytes_t data, input bit preempt = 1'b0,
                                    input int underrun_beat = -1, input int err_beat = -1,
                                    input bit ts_request = 1'b0, input int offer_delay = 0);
    tx_frame frame;
    frame = new();
    frame.offer_delay = offer_delay;
    frame.offer_cycle = -1;
    frame.id = next_id++;
    frame.data = data;
    frame.preempt = preempt;
    frame.underrun_beat = underrun_beat;
    frame.err_beat = err_beat;
    frame.ts_request = ts_request;
    frame.ts_tag = 8'($urandom);
    tx_queue[preempt].push_back(frame);
  endfunction

  task automatic tx_drive(input int source);
    logic [63:0] data;
    logic [ 7:0] keep;
    int          beats;
    if (tx_current[source] == null && tx_queue[source].size() != 0) begin
      tx_current[source] = tx_queue[source].pop_front();
      tx_beat[source] = 0;
      tx_stalled[source] = 1'b0;
    end
    // a sop may be held back for some cycles after the previous eop
    if (tx_current[source] == null || (tx_beat[source] == 0
        && cycle < tx_last_eop + longint'(tx_current[source].offer_delay))) begin
      if (source == 0) tx_express.valid <= 1'b0;
      else tx_preempt.valid <= 1'b0;
      return;
    end
    if (tx_beat[source] == 0 && tx_current[source].offer_cycle < 0) begin
      tx_current[source].offer_cycle = cycle + 1;
    end
    beats = (tx_current[source].data.size() + 7) / 8;
    data  = '0;
    keep  = '0;
    for (int lane = 0; lane < 8; lane++) begin
      int index;
      index = 8 * tx_beat[source] + lane;
      if (index < tx_current[source].data.size()) begin
        data[8*lane+:8] = tx_current[source].data[index];
        keep[lane] = 1'b1;
      end else begin
        // bytes past keep are junk the MAC must mask, and stay put while the beat waits
        data[8*lane+:8] = 8'(index * 37 + 5);
      end
    end
    if (source == 0) begin
      tx_express.valid <= !(tx_beat[source] == tx_current[source].underrun_beat
                            && !tx_stalled[source]);
      tx_express.data <= data;
      tx_express.keep <= keep;
      tx_express.sop <= tx_beat[source] == 0;
      tx_express.eop <= tx_beat[source] == beats - 1;
      tx_express.err <= tx_beat[source] == tx_current[source].err_beat;
      tx_express.meta <= '0;
      tx_express.meta.edit.ts_request <= tx_current[source].ts_request;
      tx_express.meta.edit.ts_tag <= tx_current[source].ts_tag;
    end else begin
      tx_preempt.valid <= !(tx_beat[source] == tx_current[source].underrun_beat
                            && !tx_stalled[source]);
      tx_preempt.data <= data;
      tx_preempt.keep <= keep;
      tx_preempt.sop <= tx_beat[source] == 0;
      tx_preempt.eop <= tx_beat[source] == beats - 1;
      tx_preempt.err <= tx_beat[source] == tx_current[source].err_beat;
      tx_preempt.meta <= '0;
      tx_preempt.meta.edit.ts_request <= tx_current[source].ts_request;
      tx_preempt.meta.edit.ts_tag <= tx_current[source].ts_tag;
    end
  endtask

  // a beat is taken at a clock edge with valid and ready, then the next one is presented
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int source = 0; source < 2; source++) begin
        if (tx_current[source] != null) tx_current[source] = null;
      end
      tx_express.valid <= 1'b0;
      tx_preempt.valid <= 1'b0;
    end else begin
      for (int source = 0; source < 2; source++) begin
        logic valid;
        logic ready;
        logic sop;
        logic eop;
        valid = source == 0 ? tx_express.valid : tx_preempt.valid;
        ready = source == 0 ? tx_express.ready : tx_preempt.ready;
        sop   = source == 0 ? tx_express.sop : tx_preempt.sop;
        eop   = source == 0 ? tx_express.eop : tx_preempt.eop;
        if (tx_current[source] != null && !valid && ready) begin
          tx_stalled[source] = 1'b1;
        end
        if (valid && ready) begin
          if (sop) begin
            sop_taken_cycle.push_back(cycle);
            offer_delays.push_back(tx_current[source].offer_delay);
            offer_waits.push_back(cycle - tx_current[source].offer_cycle);
          end
          if (eop) begin
            tx_last_eop = cycle;
            if (!tx_current[source].matched) tx_pending[source].push_back(tx_current[source]);
            tx_current[source] = null;
          end else begin
            tx_beat[source]++;
          end
        end
        tx_drive(source);
      end
    end
  end

  // transmit line monitor
  typedef enum int {
    LINE_IDLE,
    LINE_PREAMBLE,
    LINE_DATA,
    LINE_ERROR
  } line_state_e;

  line_state_e line_state;
  int          preamble_count;
  bytes_t      line_frame;
  longint      line_frame_start;
  longint      last_terminate;
  bit          gap_enable;
  longint      gap_sum;
  int          gap_count;
  int          gap_min;
  int          gap_max;
  int          start_gaps         [$];
  int unsigned remote_fault_words;
  int unsigned line_frames;
  int unsigned line_errors;
  int unsigned line_lane_starts   [2];
  longint      start_delay_min;
  longint      start_delay_max;
  bit          expect_no_start;
  bit          ts_check_enable;
  bytes_t      last_line_frame;
  ptp_time_t   ts_seen            [$];
  byte         ts_tag_seen        [$];

  logic        prev_rst_n;
  initial prev_rst_n = 1'b1;
  always @(posedge clk) prev_rst_n <= rst_n;

  always @(posedge clk) begin
    if (rst_n && tx_ts_valid) begin
      ts_seen.push_back(tx_ts);
      ts_tag_seen.push_back(tx_ts_tag);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!(gmii_txc == 8'hFF && gmii_txd == {8{CHAR_IDLE}}) && !prev_rst_n) begin
        fail("line not idle in reset");
      end
      line_state <= LINE_IDLE;
    end else begin
      line_state_e state;
      state = line_state;
      if (gmii_txc[3:0] == 4'b0001 && gmii_txd[31:0] == {SEQ_REMOTE_FAULT, 16'h0, CHAR_SEQUENCE})
        remote_fault_words++;
      for (int lane = 0; lane < 8; lane++) begin
        byte unsigned value;
        bit           ctrl;
        longint       position;
        value = gmii_txd[8*lane+:8];
        ctrl = gmii_txc[lane];
        position = cycle * 8 + longint'(lane);
        unique case (state)
          LINE_IDLE: begin
            if (ctrl && value == CHAR_START) begin
              if (lane % 4 != 0) fail($sformatf("start in lane %0d", lane));
              else line_lane_starts[lane/4]++;
              if (expect_no_start) fail("frame started during a fault or while disabled");
              if (gap_enable && last_terminate >= 0) begin
                int gap;
                gap = int'(position - last_terminate);
                gap_sum += longint'(gap);
                gap_count++;
                if (gap < gap_min) gap_min = gap;
                if (gap > gap_max) gap_max = gap;
                start_gaps.push_back(gap);
              end
              line_frame_start = cycle;
              line_start_cycles.push_back(cycle);
              state = LINE_PREAMBLE;
              preamble_count = 0;
              line_frame = {};
            end else
            if (ctrl && value == CHAR_SEQUENCE && lane % 4 == 0) begin
            end else
            if (ctrl && value == CHAR_IDLE) begin
            end else
            if (!ctrl && value inside {8'h00, SEQ_REMOTE_FAULT}) begin
            end else begin
              fail($sformatf("unexpected character %02x (control %0d) between frames", value, ctrl
                   ));
            end
          end
          LINE_PREAMBLE: begin
            if (ctrl || value != (preamble_count == 6 ? SFD : PREAMBLE_BYTE)) begin
              fail("bad preamble sent");
            end
            preamble_count++;
            if (preamble_count == 7) state = LINE_DATA;
          end
          LINE_DATA: begin
            if (!ctrl) begin
              line_frame.push_back(value);
            end else if (value == CHAR_TERMINATE) begin
              last_terminate = position;
              line_end_cycles.push_back(cycle);
              line_frame_done(1'b0);
              state = LINE_IDLE;
            end else if (value == CHAR_ERROR) begin
              state = LINE_ERROR;
            end else begin
              fail($sformatf("control %02x inside a frame", value));
              state = LINE_IDLE;
            end
          end
          default: begin
            if (!(ctrl && value == CHAR_TERMINATE))
              fail("error character not followed by terminate");
            last_terminate = position;
            line_end_cycles.push_back(cycle);
            line_frame_done(1'b1);
            state = LINE_IDLE;
          end
        endcase
      end
      line_state <= state;
    end
  end

  function automatic void line_frame_done(input bit cut);
    tx_frame        frame;
    bytes_t         expected;
    bytes_t         payload;
    bit      [31:0] fcs;
    int             source;
    int             taken;
    line_frames++;
    source = -1;
    if (!cut) begin
      if (line_frame.size() < MIN_FRAME)
        fail($sformatf("short frame of %0d bytes sent", line_frame.size()));
      payload = line_frame[0:line_frame.size()-5];
      fcs = {line_frame[$], line_frame[$-1], line_frame[$-2], line_frame[$-3]};
      if (fcs != fcs_of(payload)) fail("bad FCS sent");
      last_line_frame = payload;
    end else begin
      line_errors++;
    end
    // a cut frame is on the line before the MAC has taken and dropped the rest of its beats
    for (int candidate = 0; candidate < 2 && source < 0; candidate++) begin
      frame = null;
      if (tx_pending[candidate].size() != 0) frame = tx_pending[candidate][0];
      else if (cut && tx_current[candidate] != null) frame = tx_current[candidate];
      if (frame != null) begin
        expected = frame.data;
        while (expected.size() < MIN_FRAME - FCS_BYTES) expected.push_back(8'h00);
        if (cut) begin
          if ((frame.underrun_beat >= 0 || frame.err_beat >= 0)
              && line_frame.size() <= expected.size()) begin
            bytes_t prefix;
            for (int i = 0; i < line_frame.size(); i++) prefix.push_back(expected[i]);
            if (bytes_equal(line_frame, prefix)) source = candidate;
          end
        end else if (bytes_equal(
                payload, expected
            ) && frame.underrun_beat < 0 && frame.err_beat < 0) begin
          source = candidate;
        end
      end
    end
    if (source < 0) begin
      fail($sformatf("sent frame of %0d bytes matches no submitted frame", line_frame.size()));
      return;
    end
    if (tx_pending[source].size() != 0) begin
      frame = tx_pending[source].pop_front();
    end else begin
      frame = tx_current[source];
      frame.matched = 1'b1;
    end
    if (cut) begin
      expect_count[CNT_TX_UNDERRUN]++;
    end else begin
      expect_count[CNT_TX_FRAMES]++;
      expect_tx_bytes += longint'(line_frame.size());
    end
    if (loopback) begin
      rx_expect looped;
      looped = new();
      looped.loopback = 1'b1;
      looped.cut = 1'b0;
      if (cut) begin
        // the receiver sees the error character
        looped.err = RX_CODE;
        looped.check_data = 1'b0;
        looped.length = -1;
        expect_count[CNT_RX_CODE_ERR]++;
      end else begin
        looped.err = RX_OK;
        looped.check_data = 1'b1;
        looped.data = payload;
        looped.length = payload.size();
        expect_count[CNT_RX_FRAMES]++;
        expect_rx_bytes += longint'(line_frame.size());
      end
      rx_expected.push_back(looped);
    end
    taken = sop_taken_cycle.size() != 0 ? 1 : 0;
    if (taken != 0) begin
      longint taken_cycle;
      taken_cycle = sop_taken_cycle.pop_front();
      if (line_frame_start - taken_cycle < start_delay_min) begin
        start_delay_min = line_frame_start - taken_cycle;
      end
      if (line_frame_start - taken_cycle > start_delay_max) begin
        start_delay_max = line_frame_start - taken_cycle;
      end
      if (line_frame_start - taken_cycle != 4) begin
        fail($sformatf(
             "start %0d cycles after the sop beat was taken", line_frame_start - taken_cycle));
      end
    end else begin
      fail("frame sent without a sop beat taken");
    end
    if (frame.ts_request) begin
      if (ts_seen.size() == 0) begin
        fail("no egress timestamp");
      end else begin
        ptp_time_t seen;
        ptp_time_t ts_expected;
        byte       tag;
        seen = ts_seen.pop_front();
        tag = ts_tag_seen.pop_front();
        ts_expected = stamp_of(line_frame_start, cfg.tx_ts_offset);
        if (seen != ts_expected || tag != frame.ts_tag) begin
          fail($sformatf(
               "egress timestamp %0d.%09d tag %0d, expected %0d.%09d tag %0d",
               seen.sec,
               seen.ns,
               tag,
               ts_expected.sec,
               ts_expected.ns,
               frame.ts_tag
               ));
        end
      end
    end
  endfunction

  // helpers
  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_rx_drained(input int limit = 100_000);
    int waited;
    waited = 0;
    while ((word_data.size() != 0 || rx_expected.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(10);
    if (rx_expected.size() != 0) begin
      fail($sformatf("%0d receive frames missing", rx_expected.size()));
      rx_expected = {};
    end
  endtask

  task automatic wait_tx_drained(input int limit = 200_000);
    int waited;
    waited = 0;
    while ((tx_queue[0].size() != 0 || tx_queue[1].size() != 0 || tx_current[0] != null
            || tx_current[1] != null || tx_pending[0].size() != 0 || tx_pending[1].size() != 0)
           && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(10);
    if (waited >= limit) fail("transmit did not drain");
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  function automatic void gap_reset();
    gap_sum = 0;
    gap_count = 0;
    gap_min = 1000;
    gap_max = 0;
    last_terminate = -1;
  endfunction

  // phases
  // init_with_start 1 raises init_done in the cycle of the next start character, 2 one cycle
  // after it
  task automatic phase_first_start(input int init_mode);
    int max_frame;
    max_frame = 2048;
    // nothing is received before initialization ends
    rx_frame(random_bytes(100), 0, 12, CORRUPT_NONE, max_frame, 1'b0);
    line_flush();
    wait_rx_drained();
    if (init_mode == 2) begin
      // a start one cycle ahead of the end of initialization is ignored with its frame
      rx_frame(random_bytes(300), 4, 12, CORRUPT_NONE, max_frame, 1'b0);
    end else begin
      rx_frame(random_bytes(300), 0, 12, CORRUPT_NONE, max_frame);
    end
    init_with_start = init_mode;
    line_flush();
    wait_rx_drained();
    if (!init_done) fail("initialization did not end");
    rx_frame(random_bytes(80), 0, 12, CORRUPT_NONE, max_frame);
    line_flush();
    wait_rx_drained();
    check_counters("first start");
  endtask

  task automatic phase_rx_lengths();
    int max_frame;
    max_frame = 2048;
    cfg.max_frame <= LEN_W'(max_frame);
    for (int length = MIN_FRAME; length <= MAX_FRAME_LIMIT; length++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        rx_frame(random_bytes(length - 4), lane, $urandom_range(5, 24), CORRUPT_NONE, max_frame);
      end
      if (length % 64 == 0) line_flush();
    end
    line_flush();
    wait_rx_drained(2_000_000);
    check_counters("receive lengths");
  endtask

  task automatic phase_rx_errors();
    int max_frame;
    max_frame = 1518;
    cfg.max_frame <= LEN_W'(max_frame);
    wait_cycles(2);
    for (int round = 0; round < 40; round++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        int length;
        length = $urandom_range(64, 1518);
        rx_frame(random_bytes(length - 4), lane, 5, CORRUPT_PREAMBLE, max_frame);
        rx_frame(random_bytes(length - 4), lane, 5, CORRUPT_SFD, max_frame);
        rx_frame(random_bytes(length - 4), lane, 5, CORRUPT_ERROR_CHAR, max_frame);
        rx_frame(random_bytes(length - 4), lane, 5, CORRUPT_IDLE_INSIDE, max_frame);
        rx_frame(random_bytes(length - 4), lane, 9, CORRUPT_NO_TERMINATE, max_frame);
        rx_frame(random_bytes(length - 4), lane, 5, CORRUPT_FCS, max_frame);
        rx_frame(random_bytes(length - 4), lane, 5, CORRUPT_PREAMBLE_AND_ERROR, max_frame);
        rx_frame(random_bytes(length - 4), lane, 5, CORRUPT_FCS_AND_ERROR, max_frame);
        // runts, runts with a bad FCS, and the shortest frames of all
        rx_frame(random_bytes($urandom_range(1, 59)), lane, 5, CORRUPT_NONE, max_frame);
        rx_frame(random_bytes($urandom_range(1, 59)), lane, 5, CORRUPT_FCS, max_frame);
        rx_frame(random_bytes($urandom_range(0, 3)), lane, 5, CORRUPT_NONE, max_frame);
        rx_frame(random_bytes(0), lane, 5, CORRUPT_IDLE_INSIDE, max_frame);
        rx_cut_preamble(lane, $urandom_range(0, 6), max_frame);
        // a start character in the preamble ends the frame and starts nothing
        rx_cut_preamble(lane, 3, max_frame, CHAR_START);
        rx_cut_after_sfd(lane, $urandom_range(0, 3));
        // oversize near the limit and far past it, with and without other errors
        rx_frame(random_bytes(max_frame - 4 + $urandom_range(1, 12)), lane, 5, CORRUPT_NONE,
                 max_frame);
        rx_frame(random_bytes(max_frame - 4 + $urandom_range(1, 12)), lane, 5, CORRUPT_FCS,
                 max_frame);
        rx_frame(random_bytes(max_frame - 4), lane, 5, CORRUPT_NONE, max_frame);
        rx_frame(random_bytes(max_frame + $urandom_range(8, 600)), lane, 5, CORRUPT_NONE,
                 max_frame);
        rx_frame(random_bytes(max_frame + $urandom_range(8, 600)), lane, 5, CORRUPT_PREAMBLE,
                 max_frame);
        rx_frame(random_bytes(max_frame + $urandom_range(8, 600)), lane, 5, CORRUPT_FCS_AND_ERROR,
                 max_frame);
        rx_frame(random_bytes(max_frame + $urandom_range(8, 600)), lane, 5, CORRUPT_NO_TERMINATE,
                 max_frame);
        // the shortest and the longest gaps
        rx_frame(random_bytes(60), lane, 5, CORRUPT_NONE, max_frame);
        rx_frame(random_bytes(61), lane, 5, CORRUPT_NONE, max_frame);
        rx_frame(random_bytes(63), lane, 200, CORRUPT_NONE, max_frame);
      end
      line_flush();
    end
    wait_rx_drained(2_000_000);
    check_counters("receive errors");
  endtask

  task automatic phase_tx_lengths(input bit both_sources);
    int max_frame;
    max_frame = 2048;
    cfg.max_frame <= LEN_W'(max_frame);
    loopback <= 1'b1;
    wait_cycles(4);
    line_start_cycles = {};
    line_end_cycles   = {};
    gap_reset();
    gap_enable = 1'b1;
    for (int length = 1; length <= MAX_FRAME_LIMIT - 4; length++) begin
      bytes_t data;
      bit     preempt;
      data = random_bytes(length);
      preempt = both_sources && $urandom_range(0, 3) == 0;
      tx_submit(data, preempt, -1, -1, $urandom_range(0, 7) == 0);
      if (both_sources && length > 200) break;
    end
    wait_tx_drained(2_000_000);
    wait_rx_drained();
    gap_enable = 1'b0;
    loopback <= 1'b0;
    $display("gaps: %0d back to back, %0d to %0d bytes, %0d bytes in all (average 12 gives %0d)",
             gap_count, gap_min, gap_max, gap_sum, 12 * gap_count);
    if (gap_min < 9 || gap_max > 15) fail("gap outside 9 to 15 bytes");
    if (gap_sum > 12 * gap_count + 3 || gap_sum < 12 * gap_count - 3) begin
      fail("average gap is not 12 bytes");
    end
    check_counters("transmit lengths");
  endtask

  // The source offers each sop 1 to 5 cycles after the previous eop. A sop offered within 2
  // cycles is there by the earliest start, so the gap stays 9 to 15 bytes; a later one starts
  // in the cycle it is offered and is taken in the next.
  task automatic phase_tx_offer();
    int paced;
    int late;
    loopback <= 1'b1;
    wait_cycles(4);
    line_start_cycles = {};
    line_end_cycles = {};
    offer_delays = {};
    offer_waits = {};
    start_gaps = {};
    gap_reset();
    gap_enable = 1'b1;
    for (int length = 60; length < 460; length++) begin
      tx_submit(random_bytes(length), 1'b0, -1, -1, 1'b0, length % 5);
    end
    wait_tx_drained(2_000_000);
    wait_rx_drained();
    gap_enable = 1'b0;
    loopback <= 1'b0;
    paced = 0;
    late  = 0;
    // the first frame's start has no gap in this phase, so gaps and sop beats align at the end
    if (start_gaps.size() + 1 < offer_delays.size() || start_gaps.size() > offer_delays.size()) begin
      fail($sformatf("%0d sop beats taken for %0d gaps", offer_delays.size(), start_gaps.size()));
    end
    for (int k = 1; k < offer_delays.size(); k++) begin
      int gap_index;
      gap_index = k - (offer_delays.size() - start_gaps.size());
      if (gap_index < 0) continue;
      // the port takes the eop beat a cycle before its MAC does, so the earliest start is a
      // cycle later here
      if (offer_delays[k] <= 2) begin
        paced++;
        if (start_gaps[gap_index] < 9 || start_gaps[gap_index] > 15) begin
          fail($sformatf(
               "sop offered %0d cycles after the eop: gap of %0d bytes",
               offer_delays[k] + 1,
               start_gaps[gap_index]
               ));
        end
      end else begin
        late++;
        // the transparent clock stage takes the sop beat in the cycle the MAC starts the frame
        if (offer_waits[k] != 0) begin
          fail($sformatf(
               "sop offered %0d cycles after the eop: taken %0d cycles later",
               offer_delays[k] + 1,
               offer_waits[k]
               ));
        end
      end
    end
    $display(
        "sop offers: %0d offered by the earliest start with 9 to 15 byte gaps, %0d later and taken at once",
        paced, late);
    check_counters("sop offers");
  endtask

  task automatic phase_tx_errors();
    loopback <= 1'b1;
    wait_cycles(4);
    line_start_cycles = {};
    line_end_cycles   = {};
    for (int round = 0; round < 60; round++) begin
      int length;
      int beats;
      length = $urandom_range(20, 600);
      beats  = (length + 7) / 8;
      if (round % 2 == 0) tx_submit(random_bytes(length), 1'b0, $urandom_range(1, beats - 1), -1);
      else tx_submit(random_bytes(length), 1'b0, -1, $urandom_range(0, beats - 1));
      tx_submit(random_bytes(length));
    end
    wait_tx_drained();
    wait_rx_drained();
    loopback <= 1'b0;
    check_counters("transmit errors");
  endtask

  task automatic phase_disabled();
    int frames_before;
    // receive disabled: nothing delivered or counted
    cfg.rx_enable <= 1'b0;
    wait_cycles(2);
    for (int i = 0; i < 10; i++) begin
      rx_frame(random_bytes($urandom_range(60, 300)), 0, 12, CORRUPT_NONE, 2048, 1'b0);
      rx_frame(random_bytes($urandom_range(10, 30)), 4, 12, CORRUPT_FCS, 2048, 1'b0);
    end
    line_flush();
    wait_rx_drained();
    cfg.rx_enable <= 1'b1;
    // transmit disabled: idle and no beats taken
    cfg.tx_enable <= 1'b0;
    wait_cycles(2);
    frames_before   = line_frames;
    expect_no_start = 1'b1;
    tx_submit(random_bytes(100));
    wait_cycles(500);
    if (tx_express.ready) fail("beat taken while transmit is disabled");
    if (line_frames != frames_before) fail("frame sent while transmit is disabled");
    expect_no_start = 1'b0;
    cfg.tx_enable <= 1'b1;
    wait_tx_drained();
    check_counters("disabled");
  endtask

  task automatic phase_link_fault();
    int     rf_before;
    longint last_fault;
    // local fault: remote fault sent in place of idle, frames held
    line_fault_words(20, SEQ_LOCAL_FAULT);
    wait_cycles(3);
    if (!link_fault) fail("link fault not raised by local fault");
    rf_before = remote_fault_words;
    expect_no_start = 1'b1;
    tx_submit(random_bytes(200));
    wait_cycles(30);
    if (remote_fault_words - rf_before < 10) fail("no remote fault sent during local fault");
    // the state ends 128 cycles after the last ordered set
    last_fault = cycle;
    while (link_fault) @(posedge clk);
    $display("link fault ended %0d cycles after the last check point", cycle - last_fault);
    expect_no_start = 1'b0;
    wait_tx_drained();
    // remote fault: idle in place of frames
    line_fault_words(1, SEQ_REMOTE_FAULT);
    wait_cycles(3);
    if (!link_fault) fail("link fault not raised by remote fault");
    expect_no_start = 1'b1;
    rf_before = remote_fault_words;
    tx_submit(random_bytes(100));
    wait_cycles(100);
    if (remote_fault_words != rf_before) fail("remote fault sent during remote fault");
    while (link_fault) @(posedge clk);
    expect_no_start = 1'b0;
    wait_tx_drained();
    // a fault that arrives while a frame is sent lets the frame finish, then holds the next
    wait_cycles(FAULT_CLEAR_CYCLES);
    tx_submit(random_bytes(1500));
    while (line_state != LINE_DATA) @(posedge clk);
    line_fault_words(250, SEQ_LOCAL_FAULT);
    while (tx_pending[0].size() != 0 || tx_current[0] != null) @(posedge clk);
    expect_no_start = 1'b1;
    wait_cycles(10);
    tx_submit(random_bytes(100));
    wait_cycles(50);
    if (tx_current[0] == null || sop_taken_cycle.size() != 0) begin
      fail("frame after a mid-frame fault was not held");
    end
    while (link_fault) @(posedge clk);
    expect_no_start = 1'b0;
    wait_tx_drained();
    // receive goes on through a fault that ends in the middle of a frame
    line_fault_words(4, SEQ_LOCAL_FAULT);
    line_idle(8);
    rx_frame(random_bytes(1400), 4, 12, CORRUPT_NONE, 2048);
    line_flush();
    wait_rx_drained();
    while (link_fault) @(posedge clk);
    wait_tx_drained();
    check_counters("link fault");
  endtask

  task automatic phase_fault_timing();
    longint fault_cycle;
    longint rise_cycle;
    longint fall_cycle;
    wait_cycles(FAULT_CLEAR_CYCLES + 10);
    line_fault_words(1, SEQ_LOCAL_FAULT);
    rise_cycle = -1;
    fall_cycle = -1;
    for (int i = 0; i < FAULT_CLEAR_CYCLES + 20; i++) begin
      @(posedge clk);
      if (link_fault && rise_cycle < 0) rise_cycle = cycle;
      if (!link_fault && rise_cycle >= 0 && fall_cycle < 0) fall_cycle = cycle;
    end
    fault_cycle = last_fault_word;
    $display("link fault: ordered set in cycle %0d, raised in %0d, lowered in %0d", fault_cycle,
             rise_cycle, fall_cycle);
    if (rise_cycle - fault_cycle != 2) fail("link fault not raised two cycles after the set");
    if (fall_cycle - fault_cycle != longint'(FAULT_CLEAR_CYCLES))
      fail("link fault held for the wrong time");
  endtask

  task automatic phase_reset();
    // reset while a frame is sent and one is received
    tx_submit(random_bytes(1000));
    rx_frame(random_bytes(1000), 0, 12, CORRUPT_NONE, 2048, 1'b0);
    line_flush();
    while (line_state != LINE_DATA) @(posedge clk);
    wait_cycles(20);
    init_drop = 1'b1;
    reset_dut(5);
    tx_pending[0] = {};
    sop_taken_cycle = {};
    rx_expected = {};
    ts_seen = {};
    ts_tag_seen = {};
    word_data = {};
    word_ctrl = {};
    word_start = {};
    word_end = {};
    line_start_cycles = {};
    line_end_cycles = {};
    for (int n = 0; n < PORT_CNT_NUM; n++) begin
      count[n] = 0;
      expect_count[n] = 0;
    end
    rx_bytes_total  = 0;
    tx_bytes_total  = 0;
    expect_rx_bytes = 0;
    expect_tx_bytes = 0;
    wait_cycles(50);
    phase_first_start(1);
    tx_submit(random_bytes(100));
    wait_tx_drained();
    check_counters("reset");
  endtask

  // One cycle of reset across a frame with a bad FCS, then more such frames during
  // initialization, which must be ignored. init_done falls after the reset edge, as the units'
  // initialization flags do.
  task automatic phase_short_reset();
    rx_frame(random_bytes(1000), 0, 12, CORRUPT_FCS, 2048, 1'b0);
    line_flush();
    while (word_data.size() > 100) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    init_done <= 1'b0;
    rx_expected = {};
    for (int n = 0; n < PORT_CNT_NUM; n++) begin
      count[n] = 0;
      expect_count[n] = 0;
    end
    rx_bytes_total  = 0;
    expect_rx_bytes = 0;
    for (int frame = 0; frame < 3; frame++) begin
      rx_frame(random_bytes(60 + 100 * frame), 4 * (frame % 2), 12 + 40 * frame, CORRUPT_FCS,
               2048, 1'b0);
    end
    line_flush();
    wait_rx_drained();
    wait_cycles(40);
    check_counters("during initialization after one cycle of reset");
    phase_first_start(1);
    check_counters("one cycle of reset");
  endtask

  // main sequence
  initial begin
    errors = 0;
    next_id = 0;
    tx_last_eop = -1000;
    start_delay_min = 1000;
    start_delay_max = 0;
    loopback = 1'b0;
    init_drop = 1'b1;
    gap_enable = 1'b0;
    expect_no_start = 1'b0;
    gap_reset();
    cfg = '0;
    cfg.rx_enable = 1'b1;
    cfg.tx_enable = 1'b1;
    cfg.max_frame = LEN_W'(DEFAULT_MAX_FRAME);
    cfg.rx_ts_offset = 32'($urandom_range(0, 400)) - 32'd200;
    cfg.tx_ts_offset = 32'($urandom_range(0, 400)) - 32'd200;
    tx_express.valid = 1'b0;
    tx_preempt.valid = 1'b0;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);

    init_with_start = 0;
    init_late = 1'b0;
    phase_first_start(2);
    $display("first start done at cycle %0d", cycle);
    phase_rx_lengths();
    $display("receive lengths done at cycle %0d", cycle);
    cfg.rx_ts_offset <= 32'h8000_0000 + 32'($urandom_range(0, 1000));
    phase_rx_errors();
    $display("receive errors done at cycle %0d", cycle);
    cfg.rx_ts_offset <= 32'h7FFF_FFFF - 32'($urandom_range(0, 1000));
    cfg.tx_ts_offset <= 32'h8000_0000 + 32'($urandom_range(0, 1000));
    phase_tx_lengths(1'b0);
    $display("transmit lengths done at cycle %0d", cycle);
    cfg.tx_ts_offset <= 32'h7FFF_FFFF - 32'($urandom_range(0, 1000));
    phase_tx_lengths(1'b1);
    $display("two sources done at cycle %0d", cycle);
    phase_tx_offer();
    $display("sop offers done at cycle %0d", cycle);
    phase_tx_errors();
    $display("transmit errors done at cycle %0d", cycle);
    phase_disabled();
    $display("disabled done at cycle %0d", cycle);
    phase_link_fault();
    phase_fault_timing();
    $display("link fault done at cycle %0d", cycle);
    phase_reset();
    $display("reset done at cycle %0d", cycle);
    phase_short_reset();
    $display("one-cycle reset done at cycle %0d", cycle);

    $display("sent frames started in lane 0 %0d times and in lane 4 %0d times",
             line_lane_starts[0], line_lane_starts[1]);
    $display("start character %0d to %0d cycles after the sop beat was taken", start_delay_min,
             start_delay_max);
    if (line_lane_starts[0] == 0 || line_lane_starts[1] == 0) fail("a start lane was never used");
    $display("%0d receive frames, %0d sent frames, %0d cut frames, %0d errors", rx_frames_seen,
             line_frames, line_errors, errors);
    $display("elapsed stamps with an offset near the negative end %0d, near the positive end %0d",
             rx_elapsed_low, rx_elapsed_high);
    if (rx_elapsed_low == 0 || rx_elapsed_high == 0) fail("an offset range end was never used");
    if (errors != 0) $fatal(1, "tb_nt_port failed");
    $display("PASS tb_nt_port");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: port test did not finish");
  end

endmodule
