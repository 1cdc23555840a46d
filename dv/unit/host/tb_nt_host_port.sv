module tb_nt_host_port;
  import nt_pkg::*;

  localparam int RX_DELAY = 3;
  localparam int MIN_HOST_BYTES = 60;
  localparam int MAX_HOST_BYTES = DEFAULT_MAX_FRAME - FCS_BYTES;
  localparam int FRAMES_PER_PHASE = 400;
  localparam int INIT_CYCLES = 25;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int MAX_REPORTS = 20;

  logic                clk;
  port_cfg_t           host_cfg;
  logic                rst_n;
  logic                init_done;
  logic                s_axis_tvalid;
  logic                s_axis_tready;
  logic         [63:0] s_axis_tdata;
  logic         [ 7:0] s_axis_tkeep;
  logic                s_axis_tlast;
  logic                m_axis_tvalid;
  logic                m_axis_tready;
  logic         [63:0] m_axis_tdata;
  logic         [ 7:0] m_axis_tkeep;
  logic                m_axis_tlast;
  port_cnt_ev_t        cnt_ev;

  nt_time_if time_now ();
  nt_rx_if rx ();
  nt_stream_if tx ();

  nt_host_port dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .time_in      (time_now.sink),
      .cfg          (host_cfg),
      .rx           (rx.source),
      .tx           (tx.sink),
      .cnt_ev       (cnt_ev)
  );

  nt_host_bind binds ();

  // MAX_FRAME of port 8, changed only while no transfer is in flight
  logic [LEN_W-1:0] max_frame;

  always_comb begin
    host_cfg = '0;
    host_cfg.max_frame = max_frame;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned num_errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // a distinct time for every cycle
  assign time_now.now.sec = 48'(cycle) * 48'd3 + 48'h1_0000_0000;
  assign time_now.now.ns  = cycle ^ 32'h5A5A_0000;
  assign time_now.elapsed = '{ns: cycle * 32'd7 + 32'h1234_0000, frac: 16'(cycle) ^ 16'hA5A5};
  assign time_now.elapsed_ahead = '0;

  task automatic fail(input string text);
    num_errors++;
    if (num_errors <= MAX_REPORTS) begin
      $display("cycle %0d: %s", cycle, text);
    end
  endtask

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [7:0] last_keep(input int length);
    int bytes = length % 8;
    return (bytes == 0) ? 8'hFF : 8'((1 << bytes) - 1);
  endfunction

  // stimulus knobs, changed by phase
  int s_gap_percent;
  int m_ready_percent;
  int tx_gap_percent;

  // host to bridge stimulus
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
  } axis_word_t;

  axis_word_t s_words[$];
  int s_frames_queued;

  function automatic int pick_host_length();
    int choice = $urandom_range(99);
    if (choice < 8) return $urandom_range(MIN_HOST_BYTES - 1, 1);
    if (choice < 12) return MIN_HOST_BYTES - 1 + $urandom_range(1);
    if (choice < 16) return MAX_HOST_BYTES + $urandom_range(1);
    if (choice < 22) return $urandom_range(MAX_HOST_BYTES + 120, MAX_HOST_BYTES + 2);
    if (choice < 26) return 0;
    return $urandom_range(400, MIN_HOST_BYTES);
  endfunction

  task automatic queue_host_frame();
    queue_host_bytes(pick_host_length());
  endtask

  task automatic queue_host_bytes(input int length);
    int num_words;
    axis_word_t word;

    word.data = random_word();
    word.keep = 8'hFF;
    word.last = 1'b0;
    // prefix only, ended on either word
    if (length == 0) begin
      word.last = ($urandom_range(1) == 0);
      s_words.push_back(word);
      if (!word.last) begin
        word.data = random_word();
        word.last = 1'b1;
        s_words.push_back(word);
      end
      s_frames_queued++;
      return;
    end
    s_words.push_back(word);
    word.data = random_word();
    s_words.push_back(word);
    num_words = (length + 7) / 8;
    for (int i = 0; i < num_words; i++) begin
      word.data = random_word();
      word.last = (i == num_words - 1);
      word.keep = word.last ? last_keep(length) : 8'hFF;
      s_words.push_back(word);
    end
    s_frames_queued++;
  endtask

  // receive channel model
  typedef struct {
    int unsigned cycle;
    logic [63:0] data;
    logic [7:0]  keep;
    logic        sop;
    logic        eop;
    rx_status_t  status;
    ptp_time_t   ts;
    elapsed_t    elapsed;
    host_hdr_t   host;
  } rx_beat_t;

  typedef enum int {
    MODEL_PREFIX0,
    MODEL_PREFIX1,
    MODEL_FRAME,
    MODEL_DISCARD
  } model_state_e;

  rx_beat_t rx_expected[$];
  model_state_e model_state;
  int model_bytes;
  logic model_first;
  host_hdr_t model_host;
  ptp_time_t model_ts;
  elapsed_t model_elapsed;
  rx_beat_t model_held;

  int expect_rx_frames;
  longint expect_rx_bytes;
  int expect_rx_runt;
  int expect_rx_oversize;

  // the limit of the interface reference, below zero for a MAX_FRAME under four
  function automatic int max_host_bytes();
    return int'(max_frame) - FCS_BYTES;
  endfunction

  task automatic model_accept(input axis_word_t word);
    rx_beat_t beat;
    beat.cycle = cycle + RX_DELAY;
    beat.data = word.data;
    beat.keep = word.keep;
    beat.sop = model_first;
    beat.eop = word.last;
    beat.ts = model_ts;
    beat.elapsed = model_elapsed;
    beat.host = model_host;
    beat.status = '0;
    case (model_state)
      MODEL_PREFIX0: begin
        model_host.directed = word.data[8:0];
        model_host.ts_request = word.data[16];
        model_host.ts_tag = word.data[31:24];
        model_host.class_valid = word.data[35];
        model_host.tclass = word.data[34:32];
        if (word.last) expect_rx_runt++;
        model_state = word.last ? MODEL_PREFIX0 : MODEL_PREFIX1;
      end
      MODEL_PREFIX1: begin
        if (word.last) expect_rx_runt++;
        model_state = word.last ? MODEL_PREFIX0 : MODEL_FRAME;
        model_first = 1'b1;
        model_bytes = 0;
      end
      MODEL_FRAME: begin
        if (model_first) begin
          model_ts  = time_now.now;
          beat.ts   = model_ts;
          model_elapsed = time_now.elapsed;
          beat.elapsed = model_elapsed;
          beat.host = model_host;
        end
        model_bytes += $countones(word.keep);
        beat.status.length = LEN_W'(model_bytes);
        if (word.last) begin
          if (model_bytes > max_host_bytes()) begin
            beat.status.err = RX_OVERSIZE;
            expect_rx_oversize++;
          end else if (model_bytes < MIN_HOST_BYTES) begin
            beat.status.err = RX_RUNT;
            expect_rx_runt++;
          end else begin
            beat.status.err = RX_OK;
            expect_rx_frames++;
            expect_rx_bytes += longint'(model_bytes) + longint'(FCS_BYTES);
          end
          rx_expected.push_back(beat);
          model_state = MODEL_PREFIX0;
        end else if (model_bytes > max_host_bytes()) begin
          model_held = beat;
          model_held.eop = 1'b1;
          model_held.status.err = RX_OVERSIZE;
          model_state = MODEL_DISCARD;
        end else begin
          rx_expected.push_back(beat);
        end
        model_first = 1'b0;
      end
      MODEL_DISCARD: begin
        if (word.last) begin
          model_held.cycle = cycle + RX_DELAY;
          rx_expected.push_back(model_held);
          expect_rx_oversize++;
          model_state = MODEL_PREFIX0;
        end
      end
      default: ;
    endcase
  endtask

  // bridge to host stimulus and model
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        sop;
    logic        eop;
    tx_meta_t    meta;
  } tx_beat_t;

  tx_beat_t tx_beats[$];
  axis_word_t m_expected[$];
  int tx_frames_queued;
  int expect_tx_frames;
  longint expect_tx_bytes;

  task automatic queue_tx_frame();
    int length;
    int num_words;
    tx_meta_t meta;
    tx_beat_t beat;
    axis_word_t word;

    length = ($urandom_range(9) == 0) ? $urandom_range(MIN_HOST_BYTES, 1) :
        $urandom_range(600, MIN_HOST_BYTES);
    meta = '0;
    meta.src_port = PORT_W'($urandom_range(HOST_PORT));
    meta.length = LEN_W'(length);
    meta.ingress_ts.sec = {16'($urandom()), $urandom()};
    meta.ingress_ts.ns = $urandom();
    meta.edit.host_reason = host_reason_e'($urandom_range(3));
    meta.edit.vid = VID_W'($urandom());

    word.keep = 8'hFF;
    word.last = 1'b0;
    word.data = '0;
    word.data[3:0] = meta.src_port;
    word.data[11:8] = meta.edit.host_reason;
    word.data[31:16] = 16'(length);
    word.data[63:32] = meta.ingress_ts.ns;
    m_expected.push_back(word);
    word.data = '0;
    word.data[47:0] = meta.ingress_ts.sec;
    m_expected.push_back(word);

    num_words = (length + 7) / 8;
    for (int i = 0; i < num_words; i++) begin
      beat.data = random_word();
      beat.sop  = (i == 0);
      beat.eop  = (i == num_words - 1);
      beat.keep = beat.eop ? last_keep(length) : 8'hFF;
      beat.meta = meta;
      tx_beats.push_back(beat);
      word.data = beat.data;
      word.keep = beat.keep;
      word.last = beat.eop;
      m_expected.push_back(word);
    end
    expect_tx_frames++;
    expect_tx_bytes += longint'(length) + longint'(FCS_BYTES);
    tx_frames_queued++;
  endtask

  // observed counters
  int seen_rx_frames;
  longint seen_rx_bytes;
  int seen_rx_runt;
  int seen_rx_oversize;
  int seen_tx_frames;
  longint seen_tx_bytes;

  task automatic clear_totals();
    expect_rx_frames = 0;
    expect_rx_bytes = 0;
    expect_rx_runt = 0;
    expect_rx_oversize = 0;
    expect_tx_frames = 0;
    expect_tx_bytes = 0;
    seen_rx_frames = 0;
    seen_rx_bytes = 0;
    seen_rx_runt = 0;
    seen_rx_oversize = 0;
    seen_tx_frames = 0;
    seen_tx_bytes = 0;
  endtask

  task automatic clear_traffic();
    s_words.delete();
    rx_expected.delete();
    tx_beats.delete();
    m_expected.delete();
    model_state = MODEL_PREFIX0;
    model_first = 1'b0;
  endtask

  // monitor at the clock edge, and the stimulus applied mid-cycle
  logic next_s_tvalid;
  axis_word_t next_s_word;
  logic next_tx_valid;
  tx_beat_t next_tx_beat;
  logic next_m_tready;
  logic traffic_on;

  always @(posedge clk) begin
    if (rst_n) begin
      // host to bridge
      if (s_axis_tvalid && s_axis_tready) begin
        model_accept(s_words.pop_front());
      end
      if (rx.valid) begin
        if (rx_expected.size() == 0) begin
          fail("receive beat with none expected");
        end else begin
          rx_beat_t want;
          want = rx_expected.pop_front();
          if (want.cycle != cycle) fail($sformatf("receive beat in cycle %0d", want.cycle));
          if (rx.data != want.data || rx.keep != want.keep)
            fail($sformatf(
                 "receive data %h/%h, expected %h/%h", rx.data, rx.keep, want.data, want.keep));
          if (rx.sop != want.sop || rx.eop != want.eop)
            fail($sformatf("receive sop/eop %b%b, expected %b%b", rx.sop, rx.eop, want.sop, want.eop
                 ));
          if (rx.sop && (rx.ts != want.ts || rx.host != want.host))
            fail($sformatf(
                 "receive ts/host %h/%h, expected %h/%h", rx.ts, rx.host, want.ts, want.host));
          if (rx.sop && rx.elapsed != want.elapsed)
            fail($sformatf("receive elapsed %h, expected %h", rx.elapsed, want.elapsed));
          if (rx.eop && rx.status != want.status)
            fail($sformatf("receive status %h, expected %h", rx.status, want.status));
        end
      end else if (rx_expected.size() != 0 && rx_expected[0].cycle <= cycle) begin
        fail("expected receive beat missing");
        void'(rx_expected.pop_front());
      end

      // bridge to host
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_expected.size() == 0) begin
          fail("m_axis word with none expected");
        end else begin
          axis_word_t want;
          want = m_expected.pop_front();
          if (m_axis_tdata != want.data || m_axis_tkeep != want.keep || m_axis_tlast != want.last)
            fail($sformatf(
                 "m_axis %h/%h/%b, expected %h/%h/%b",
                 m_axis_tdata,
                 m_axis_tkeep,
                 m_axis_tlast,
                 want.data,
                 want.keep,
                 want.last
                 ));
        end
      end
      if (tx.valid && tx.ready) begin
        void'(tx_beats.pop_front());
      end

      // counters
      if (cnt_ev.inc[CNT_RX_FRAMES]) begin
        seen_rx_frames++;
        seen_rx_bytes += longint'(cnt_ev.rx_bytes);
      end
      seen_rx_runt += int'(cnt_ev.inc[CNT_RX_RUNT]);
      seen_rx_oversize += int'(cnt_ev.inc[CNT_RX_OVERSIZE]);
      if (cnt_ev.inc[CNT_TX_FRAMES]) begin
        seen_tx_frames++;
        seen_tx_bytes += longint'(cnt_ev.tx_bytes);
      end
      if ((cnt_ev.inc & ~(PORT_CNT_NUM'(1) << CNT_RX_FRAMES | PORT_CNT_NUM'(1) << CNT_RX_RUNT
          | PORT_CNT_NUM'(1) << CNT_RX_OVERSIZE | PORT_CNT_NUM'(1) << CNT_TX_FRAMES)) != '0)
        fail($sformatf("counter event %h outside the host port's counters", cnt_ev.inc));
    end

    // next s_axis word: held while not accepted
    if (s_axis_tvalid && !s_axis_tready && rst_n) begin
      next_s_tvalid = 1'b1;
    end else begin
      next_s_tvalid = traffic_on && s_words.size() != 0 && $urandom_range(99) >= s_gap_percent;
      if (next_s_tvalid) next_s_word = s_words[0];
      else next_s_word = '{data: random_word(), keep: 8'($urandom()), last: 1'($urandom())};
    end

    // next transmit beat: held while not taken
    if (tx.valid && !tx.ready && rst_n) begin
      next_tx_valid = 1'b1;
    end else begin
      next_tx_valid = traffic_on && tx_beats.size() != 0 &&
          (tx_beats[0].sop || $urandom_range(99) >= tx_gap_percent);
      if (next_tx_valid) next_tx_beat = tx_beats[0];
      else
        next_tx_beat = '{
            data: random_word(),
            keep: 8'($urandom()),
            sop: 1'b0,
            eop: 1'b0,
            meta: '0
        };
    end
    next_m_tready = $urandom_range(99) < m_ready_percent;
  end

  always @(negedge clk) begin
    s_axis_tvalid <= next_s_tvalid;
    s_axis_tdata <= next_s_word.data;
    s_axis_tkeep <= next_s_word.keep;
    s_axis_tlast <= next_s_word.last;
    tx.valid <= next_tx_valid;
    tx.data <= next_tx_beat.data;
    tx.keep <= next_tx_beat.keep;
    tx.sop <= next_tx_valid && next_tx_beat.sop;
    tx.eop <= next_tx_valid && next_tx_beat.eop;
    tx.err <= 1'b0;
    tx.meta <= next_tx_beat.meta;
    m_axis_tready <= next_m_tready;
  end

  task automatic check_totals(input string phase);
    if (seen_rx_frames != expect_rx_frames || seen_rx_bytes != expect_rx_bytes)
      fail($sformatf(
           "%s: RX_FRAMES %0d/%0d bytes, expected %0d/%0d",
           phase,
           seen_rx_frames,
           seen_rx_bytes,
           expect_rx_frames,
           expect_rx_bytes
           ));
    if (seen_rx_runt != expect_rx_runt)
      fail($sformatf("%s: RX_RUNT %0d, expected %0d", phase, seen_rx_runt, expect_rx_runt));
    if (seen_rx_oversize != expect_rx_oversize)
      fail($sformatf(
           "%s: RX_OVERSIZE %0d, expected %0d", phase, seen_rx_oversize, expect_rx_oversize));
    if (seen_tx_frames != expect_tx_frames || seen_tx_bytes != expect_tx_bytes)
      fail($sformatf(
           "%s: TX_FRAMES %0d/%0d bytes, expected %0d/%0d",
           phase,
           seen_tx_frames,
           seen_tx_bytes,
           expect_tx_frames,
           expect_tx_bytes
           ));
    $display("%s: %0d good, %0d runt, %0d oversize frames in, %0d frames out", phase,
             seen_rx_frames, seen_rx_runt, seen_rx_oversize, seen_tx_frames);
  endtask

  // traffic in flight is dropped, and new traffic waits at the port through the reset
  task automatic reset_block();
    @(negedge clk);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    clear_traffic();
    clear_totals();
    for (int i = 0; i < 4; i++) begin
      queue_host_frame();
      queue_tx_frame();
    end
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    @(negedge clk);
    init_done <= 1'b1;
  endtask

  task automatic run_phase(input string phase, input int s_gap, input int m_ready,
                           input int tx_gap);
    s_gap_percent   = s_gap;
    m_ready_percent = m_ready;
    tx_gap_percent  = tx_gap;
    for (int i = 0; i < FRAMES_PER_PHASE; i++) begin
      queue_host_frame();
      queue_tx_frame();
    end
    while (s_words.size() != 0 || m_expected.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (rx_expected.size() != 0)
      fail($sformatf("%s: %0d receive beats missing", phase, rx_expected.size()));
    check_totals(phase);
    clear_totals();
  endtask

  // frames of 60 and 100 bytes, two runts and a prefix alone under a small MAX_FRAME, with the
  // counts the reference gives, oversize before runt
  task automatic run_limit_phase(input int limit, input int good, input int oversize,
                                 input int runt);
    string phase;
    phase = $sformatf("MAX_FRAME %0d", limit);
    @(negedge clk);
    max_frame <= LEN_W'(limit);
    repeat (2) @(posedge clk);
    s_gap_percent = 20;
    queue_host_bytes(MIN_HOST_BYTES);
    queue_host_bytes(100);
    queue_host_bytes(8);
    queue_host_bytes(30);
    queue_host_bytes(0);
    while (s_words.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (rx_expected.size() != 0)
      fail($sformatf("%s: %0d receive beats missing", phase, rx_expected.size()));
    if (seen_rx_frames != good || seen_rx_oversize != oversize || seen_rx_runt != runt)
      fail($sformatf(
           "%s: %0d good, %0d oversize, %0d runt, expected %0d, %0d, %0d",
           phase,
           seen_rx_frames,
           seen_rx_oversize,
           seen_rx_runt,
           good,
           oversize,
           runt
           ));
    check_totals(phase);
    clear_totals();
    @(negedge clk);
    max_frame <= LEN_W'(DEFAULT_MAX_FRAME);
    repeat (2) @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    max_frame <= LEN_W'(DEFAULT_MAX_FRAME);
    traffic_on = 1'b1;
    clear_traffic();
    clear_totals();
    s_gap_percent   = 0;
    m_ready_percent = 100;
    tx_gap_percent  = 0;

    // traffic waits at the port from the first cycle after reset
    for (int i = 0; i < 4; i++) begin
      queue_host_frame();
      queue_tx_frame();
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    @(negedge clk);
    init_done <= 1'b1;
    while (s_words.size() != 0 || m_expected.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    check_totals("start");
    clear_totals();

    run_phase("full rate", 0, 100, 0);
    run_phase("gaps and back-pressure", 40, 50, 30);
    run_phase("heavy back-pressure", 10, 15, 0);
    run_limit_phase(0, 0, 4, 1);
    run_limit_phase(1, 0, 4, 1);
    run_limit_phase(2, 0, 4, 1);
    run_limit_phase(3, 0, 4, 1);
    run_limit_phase(4, 0, 4, 1);
    run_limit_phase(MIN_HOST_BYTES + FCS_BYTES, 1, 1, 3);

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int i = 0; i < 40; i++) begin
      queue_host_frame();
      queue_tx_frame();
    end
    repeat ($urandom_range(900, 300)) @(posedge clk);
    reset_block();
    run_phase("after reset", 30, 60, 20);

    if (num_errors != 0) begin
      $fatal(1, "tb_nt_host_port: %0d errors", num_errors);
    end
    $display("tb_nt_host_port: passed");
    $finish;
  end

endmodule
