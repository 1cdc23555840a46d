module tb_nt_mm;
  import nt_pkg::*;

  import "DPI-C" function int unsigned tb_crc32_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int TICK_CYCLES = 1024;
  localparam int VERIFY_TIME = 2;
  localparam int DELAY_TARGET = 20;
  localparam int NUM_PORTS = 2;
  localparam int NUM_SOURCES = 4;

  // delimiters of the standard, typed in for the model
  localparam byte unsigned M_PREAMBLE = 8'h55;
  localparam byte unsigned M_SFD = 8'hD5;
  localparam byte unsigned M_SMD_V = 8'h07;
  localparam byte unsigned M_SMD_R = 8'h19;
  localparam byte unsigned M_SMD_S[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam byte unsigned M_SMD_C[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam byte unsigned M_FRAG[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam byte unsigned M_START = 8'hFB;
  localparam byte unsigned M_TERMINATE = 8'hFD;
  localparam byte unsigned M_IDLE = 8'h07;
  localparam byte unsigned M_ERROR = 8'hFE;

  // the mCRC inverts the CRC's x^15 to x^0 terms, the last two bytes sent; zlib's value holds the
  // first byte sent in its low byte
  localparam bit [31:0] M_MCRC_XOR = 32'hFFFF_0000;

  // mPacket kinds of the line model
  localparam int K_EXPRESS = 0;
  localparam int K_START = 1;
  localparam int K_CONTINUE = 2;
  localparam int K_VERIFY = 3;
  localparam int K_RESPOND = 4;

  localparam int ST_DISABLED = 0;
  localparam int ST_VERIFYING = 2;
  localparam int ST_SUCCEEDED = 3;
  localparam int ST_FAILED = 4;

  typedef byte unsigned bytes_t[$];

  class frame_c;
    bytes_t data;
    longint ready_cycle;
    longint offer_cycle;
    int     meta_length = -1;
  endclass

  // one line character: {control, byte}
  typedef logic [8:0] char_t;
  typedef char_t chars_t[$];

  logic clk;
  logic rst_n [NUM_PORTS];
  logic init_done;
  int   errors;
  longint cycle;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 60) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit [31:0] crc_of(input bytes_t data);
    int unsigned crc;
    crc = 0;
    foreach (data[i]) crc = tb_crc32_byte(crc, data[i]);
    return crc;
  endfunction

  function automatic bytes_t random_bytes(input int length);
    bytes_t data;
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
    return data;
  endfunction

  function automatic bit bytes_equal(input bytes_t left, input bytes_t right);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[i]) if (left[i] != right[i]) return 1'b0;
    return 1'b1;
  endfunction

  // clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "FAIL tb_nt_mm: watchdog at cycle %0d", cycle);
    end
  end

  // two ports, A (0) and B (1), each one's line into the other's
  logic         [63:0] txd        [NUM_PORTS];
  logic         [ 7:0] txc        [NUM_PORTS];
  logic         [63:0] rxd        [NUM_PORTS];
  logic         [ 7:0] rxc        [NUM_PORTS];
  port_cfg_t           cfg;
  logic                hold       [NUM_PORTS];
  logic                link_fault [NUM_PORTS];
  logic                verify_irq [NUM_PORTS];
  port_cnt_ev_t        cnt_ev     [NUM_PORTS];

  nt_time_if time_now ();
  function automatic ptp_time_t time_at(input longint at_cycle);
    return '{sec: 48'(at_cycle >> 20), ns: 32'(at_cycle & 20'hFFFFF)};
  endfunction

  assign time_now.now = time_at(cycle);
  assign time_now.elapsed = '{ns: 32'(cycle), frac: 16'h8000};
  assign time_now.elapsed_ahead = '{ns: 32'(cycle + 4), frac: 16'h8000};

  nt_rx_if rx_express[NUM_PORTS] ();
  nt_rx_if rx_preempt[NUM_PORTS] ();
  nt_stream_if tx_stream[NUM_SOURCES] ();
  nt_reg_bus_if mm_bus[NUM_PORTS] ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic                            ts_valid;
    logic                      [7:0] ts_tag;
    ptp_time_t                       ts;
    nt_mm_pkg::preempt_state_t       preempt_state;

    nt_port #(
        .PORT_INDEX(p)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n[p]),
        .init_done        (init_done),
        .gmii_rxd         (rxd[p]),
        .gmii_rxc         (rxc[p]),
        .gmii_txd         (txd[p]),
        .gmii_txc         (txc[p]),
        .time_in          (time_now.sink),
        .cfg              (cfg),
        .rx_express       (rx_express[p].source),
        .rx_preempt       (rx_preempt[p].source),
        .tx_express       (tx_stream[2*p].sink),
        .tx_preempt       (tx_stream[2*p+1].sink),
        .tx_ts_valid      (ts_valid),
        .tx_ts_tag        (ts_tag),
        .tx_ts            (ts),
        .link_fault       (link_fault[p]),
        .hold_request     (hold[p]),
        .preempt_state    (preempt_state),
        .mm_bus           (mm_bus[p].device),
        .mm_verify_changed(verify_irq[p]),
        .cnt_ev           (cnt_ev[p])
    );
  end

  nt_mac_bind mac_binds ();
  nt_mm_bind mm_binds ();
  nt_reg_bus_bind reg_bus_binds ();

  // ---------------------------------------------------------------------------------------------
  // line taps: a queue of model characters replaces a port's receive line, a verify mPacket can
  // be dropped, and local fault can be sent to a port
  chars_t model_line [NUM_PORTS];
  int     drop_verify [NUM_PORTS];
  int     drop_start [NUM_PORTS];
  int     drop_continue [NUM_PORTS];
  bit     send_fault [NUM_PORTS];
  logic [63:0] tap_d1 [NUM_PORTS];
  logic [ 7:0] tap_c1 [NUM_PORTS];
  logic [63:0] tap_d2 [NUM_PORTS];
  logic [ 7:0] tap_c2 [NUM_PORTS];
  bit     blanking [NUM_PORTS];

  // kind of an mPacket that starts in this word: 0 none, else the line model's kind plus one
  function automatic int start_kind(input logic [63:0] word, input logic [7:0] ctrl,
                                    input logic [63:0] next_word);
    byte unsigned byte6;
    byte unsigned byte7;
    if (ctrl[0] && word[7:0] == M_START) begin
      byte6 = word[55:48];
      byte7 = word[63:56];
    end else if (ctrl[4] && word[39:32] == M_START) begin
      byte6 = next_word[23:16];
      byte7 = next_word[31:24];
    end else begin
      return 0;
    end
    if (byte6 != M_PREAMBLE) return K_CONTINUE + 1;
    if (byte7 == M_SMD_V) return K_VERIFY + 1;
    if (byte7 == M_SMD_R) return K_RESPOND + 1;
    if (byte7 == M_SFD) return K_EXPRESS + 1;
    return K_START + 1;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tap
    always @(posedge clk) begin
      tap_d1[p] <= txd[1-p];
      tap_c1[p] <= txc[1-p];
      tap_d2[p] <= tap_d1[p];
      tap_c2[p] <= tap_c1[p];
    end

    always @(posedge clk) begin
      logic [63:0] word;
      logic [ 7:0] ctrl;
      word = tap_d2[p];
      ctrl = tap_c2[p];
      if (!blanking[p]) begin
        case (start_kind(word, ctrl, tap_d1[p]))
          K_VERIFY + 1: begin
            if (drop_verify[p] > 0) begin
              blanking[p] = 1'b1;
              drop_verify[p]--;
            end
          end
          K_START + 1: begin
            if (drop_start[p] > 0) begin
              blanking[p] = 1'b1;
              drop_start[p]--;
            end
          end
          K_CONTINUE + 1: begin
            if (drop_continue[p] > 0) begin
              blanking[p] = 1'b1;
              drop_continue[p]--;
            end
          end
          default: ;
        endcase
      end
      if (send_fault[p]) begin
        rxd[p] <= {8'h01, 8'h00, 8'h00, 8'h9C, 8'h01, 8'h00, 8'h00, 8'h9C};
        rxc[p] <= 8'h11;
      end else if (model_line[p].size() > 0) begin
        for (int lane = 0; lane < 8; lane++) begin
          char_t c;
          c = model_line[p].size() > 0 ? model_line[p].pop_front() : {1'b1, M_IDLE};
          rxd[p][8*lane+:8] <= c[7:0];
          rxc[p][lane] <= c[8];
        end
      end else if (blanking[p]) begin
        rxd[p] <= {8{M_IDLE}};
        rxc[p] <= 8'hFF;
        for (int lane = 0; lane < 8; lane++) begin
          if (ctrl[lane] && word[8*lane+:8] == M_TERMINATE) blanking[p] = 1'b0;
        end
      end else begin
        rxd[p] <= word;
        rxc[p] <= ctrl;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // stream sources: A express, A preemptable, B express, B preemptable
  frame_c send_queue [NUM_SOURCES][$];
  frame_c sent_queue [NUM_SOURCES][$];
  int     beat_index [NUM_SOURCES];
  bit     offering [NUM_SOURCES];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    always @(posedge clk) begin
      frame_c frame;
      int     length;
      int     beats;
      if (!rst_n[s/2]) begin
        tx_stream[s].valid <= 1'b0;
        beat_index[s] = 0;
        offering[s] = 1'b0;
      end else begin
        if (tx_stream[s].valid && tx_stream[s].ready) begin
          frame = send_queue[s][0];
          beats = (frame.data.size() + 7) / 8;
          beat_index[s]++;
          if (beat_index[s] == beats) begin
            sent_queue[s].push_back(send_queue[s].pop_front());
            beat_index[s] = 0;
            offering[s] = 1'b0;
          end
        end
        if (send_queue[s].size() > 0 && (beat_index[s] > 0 || cycle >= send_queue[s][0].ready_cycle))
        begin
          frame = send_queue[s][0];
          length = frame.data.size();
          beats = (length + 7) / 8;
          if (beat_index[s] == 0 && !offering[s]) begin
            frame.offer_cycle = cycle + 1;
            offering[s] = 1'b1;
          end
          tx_stream[s].valid <= 1'b1;
          tx_stream[s].sop <= beat_index[s] == 0;
          tx_stream[s].eop <= beat_index[s] == beats - 1;
          tx_stream[s].err <= 1'b0;
          tx_stream[s].start_ok <= 1'b1;
          for (int lane = 0; lane < 8; lane++) begin
            int index;
            index = 8 * beat_index[s] + lane;
            tx_stream[s].data[8*lane+:8] <= index < length ? frame.data[index] : 8'h00;
            tx_stream[s].keep[lane] <= index < length;
          end
          tx_stream[s].meta <= '0;
          tx_stream[s].meta.length <= LEN_W'(frame.meta_length >= 0 ? frame.meta_length : length);
        end else begin
          tx_stream[s].valid <= 1'b0;
          tx_stream[s].sop <= 1'b0;
          tx_stream[s].eop <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // receive monitors: frames of each port's express and preemptable MACs
  typedef struct {
    bytes_t  data;
    rx_err_e err;
    ptp_time_t ts;
    longint  eop_cycle;
  } rx_frame_t;

  rx_frame_t received [NUM_SOURCES][$];
  bytes_t    rx_collect [NUM_SOURCES];
  ptp_time_t rx_sop_ts [NUM_SOURCES];

  // Start characters on each receive line, by kind: [0] SFD, [1] SMD-S. A frame's stamp is the
  // time of its own start, or of its start fragment's start, plus a fixed pipeline offset
  // learnt from the first frame.
  longint    line_start_at [NUM_PORTS][2];
  longint    high_start_at [NUM_PORTS];
  longint    stamp_offset;
  int        stamps_checked;

  function automatic void note_start(input int p, input byte unsigned byte6,
                                     input byte unsigned byte7, input longint at_cycle);
    if (byte6 != M_PREAMBLE) return;
    if (byte7 == M_SFD) line_start_at[p][0] = at_cycle;
    foreach (M_SMD_S[n]) if (byte7 == M_SMD_S[n]) line_start_at[p][1] = at_cycle;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_line_in
    always @(posedge clk) begin
      if (high_start_at[p] >= 0) note_start(p, rxd[p][23:16], rxd[p][31:24], high_start_at[p]);
      high_start_at[p] = -1;
      if (rxc[p][0] && rxd[p][7:0] == M_START) note_start(p, rxd[p][55:48], rxd[p][63:56], cycle);
      if (rxc[p][4] && rxd[p][39:32] == M_START) high_start_at[p] = cycle;
    end
  end

  longint    sop_start [NUM_SOURCES];

  function automatic void check_stamp(input int s, input ptp_time_t ts);
    longint start;
    start = sop_start[s];
    if (start < 0) return;
    if (stamps_checked == 0) stamp_offset = longint'({ts.sec[27:0], ts.ns[19:0]}) - start;
    stamps_checked++;
    if (ts != time_at(start + stamp_offset)) begin
      fail($sformatf("sink %0d: stamp %0d.%0d, expected that of the start in cycle %0d", s,
                     ts.sec, ts.ns, start));
    end
  endfunction

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_sink
    logic        valid;
    logic        sop;
    logic        eop;
    logic [63:0] data;
    logic [ 7:0] keep;
    rx_err_e     err;
    ptp_time_t   ts;
    if (s % 2 == 0) begin : g_express
      assign valid = rx_express[s/2].valid;
      assign sop = rx_express[s/2].sop;
      assign eop = rx_express[s/2].eop;
      assign data = rx_express[s/2].data;
      assign keep = rx_express[s/2].keep;
      assign err = rx_express[s/2].status.err;
      assign ts = rx_express[s/2].ts;
    end else begin : g_preempt
      assign valid = rx_preempt[s/2].valid;
      assign sop = rx_preempt[s/2].sop;
      assign eop = rx_preempt[s/2].eop;
      assign data = rx_preempt[s/2].data;
      assign keep = rx_preempt[s/2].keep;
      assign err = rx_preempt[s/2].status.err;
      assign ts = rx_preempt[s/2].ts;
    end

    ptp_time_t held_ts;
    bit        stamped;

    // the stamp changes only with a sop beat
    always @(posedge clk) begin
      if (!rst_n[s/2]) begin
        stamped = 1'b0;
      end else if (valid && sop) begin
        stamped = 1'b1;
        held_ts = ts;
      end else if (stamped && ts != held_ts) begin
        fail($sformatf("sink %0d: stamp changed outside a sop beat", s));
        held_ts = ts;
      end
    end

    always @(posedge clk) begin
      if (rst_n[s/2] && valid) begin
        if (sop) begin
          rx_collect[s] = {};
          rx_sop_ts[s] = ts;
          sop_start[s] = line_start_at[s/2][s%2];
        end
        for (int lane = 0; lane < 8; lane++) if (keep[lane]) rx_collect[s].push_back(data[8*lane+:8]);
        if (eop) begin
          rx_frame_t frame;
          frame.data = rx_collect[s];
          frame.err = err;
          frame.ts = rx_sop_ts[s];
          frame.eop_cycle = cycle;
          received[s].push_back(frame);
          if (err == RX_OK) check_stamp(s, rx_sop_ts[s]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // line model: each port's transmit line is parsed into mPackets and checked against the
  // standard's rules, with CRCs from zlib
  typedef struct {
    int     kind;
    int     frame_count;
    int     fragment_count;
    int     data_bytes;
    bit     last;
    longint start_cycle;
    int     start_lane;
  } mpacket_t;


  mpacket_t line_packets [NUM_PORTS][$];
  chars_t   line_chars [NUM_PORTS];
  bit       line_in_packet [NUM_PORTS];
  longint   line_start_cycle [NUM_PORTS];
  int       line_start_lane [NUM_PORTS];
  bytes_t   line_frame [NUM_PORTS];
  bit       line_frame_open [NUM_PORTS];
  int       line_frame_count [NUM_PORTS];
  int       line_next_fragment [NUM_PORTS];
  int       line_fragment_min [NUM_PORTS];
  int       line_expect_count [NUM_PORTS];
  int       line_error_ends [NUM_PORTS];

  function automatic void line_packet(input int p, input chars_t chars, input longint start_cycle,
                                      input int start_lane);
    mpacket_t packet;
    bytes_t   body;
    bit [31:0] crc;
    bit [31:0] received_crc;
    byte unsigned smd;
    packet.start_cycle = start_cycle;
    packet.start_lane = start_lane;
    packet.last = 1'b1;
    packet.frame_count = -1;
    packet.fragment_count = -1;
    if (chars.size() < 13) begin
      fail($sformatf("line %0d: mPacket of %0d characters", p, chars.size()));
      return;
    end
    for (int i = 1; i < chars.size(); i++) begin
      if (chars[i][8]) begin
        fail($sformatf("line %0d: control character inside an mPacket", p));
        return;
      end
      body.push_back(chars[i][7:0]);
    end
    for (int i = 0; i < 5; i++) begin
      if (body[i] != M_PREAMBLE) fail($sformatf("line %0d: preamble byte %0d", p, i));
    end
    received_crc = {body[body.size()-1], body[body.size()-2], body[body.size()-3],
                    body[body.size()-4]};
    if (body[5] != M_PREAMBLE) begin
      packet.kind = K_CONTINUE;
      packet.frame_count = -1;
      for (int n = 0; n < 4; n++) begin
        if (body[5] == M_SMD_C[n]) packet.frame_count = n;
        if (body[6] == M_FRAG[n]) packet.fragment_count = n;
      end
      if (packet.frame_count < 0 || packet.fragment_count < 0) fail("line: unknown SMD-C");
    end else begin
      smd = body[6];
      packet.kind = -1;
      if (smd == M_SFD) packet.kind = K_EXPRESS;
      if (smd == M_SMD_V) packet.kind = K_VERIFY;
      if (smd == M_SMD_R) packet.kind = K_RESPOND;
      for (int n = 0; n < 4; n++) begin
        if (smd == M_SMD_S[n]) begin
          packet.kind = K_START;
          packet.frame_count = n;
        end
      end
      if (packet.kind < 0) fail($sformatf("line %0d: unknown SMD %02x", p, smd));
    end
    body = body[7:body.size()-5];
    packet.data_bytes = body.size();

    case (packet.kind)
      K_EXPRESS: begin
        if (crc_of(body) != received_crc) fail($sformatf("line %0d: FCS", p));
      end
      K_VERIFY, K_RESPOND: begin
        if (body.size() != 60) fail("line: verify length");
        foreach (body[i]) if (body[i] != 0) fail("line: verify data");
        if ((crc_of(body) ^ M_MCRC_XOR) != received_crc) fail("line: verify mCRC");
      end
      K_START, K_CONTINUE: begin
        if (packet.kind == K_START) begin
          if (line_frame_open[p]) fail($sformatf("line %0d: start inside a preempted frame", p));
          if (packet.frame_count != line_expect_count[p]) begin
            fail($sformatf("line %0d: frame count %0d, expected %0d", p, packet.frame_count,
                           line_expect_count[p]));
          end
          line_expect_count[p] = (packet.frame_count + 1) % 4;
          line_frame[p] = {};
          line_frame_count[p] = packet.frame_count;
          line_next_fragment[p] = 0;
        end else begin
          if (!line_frame_open[p]) fail($sformatf("line %0d: continuation without a frame", p));
          if (packet.frame_count != line_frame_count[p]) fail("line: continuation frame count");
          if (packet.fragment_count != line_next_fragment[p]) fail("line: fragment count");
          line_next_fragment[p] = (line_next_fragment[p] + 1) % 4;
        end
        foreach (body[i]) line_frame[p].push_back(body[i]);
        crc = crc_of(line_frame[p]);
        if (crc == received_crc) begin
          line_frame_open[p] = 1'b0;
          if (packet.kind == K_CONTINUE && body.size() < 60) begin
            fail($sformatf("line %0d: last fragment of %0d bytes", p, body.size()));
          end
        end else if ((crc ^ M_MCRC_XOR) == received_crc) begin
          line_frame_open[p] = 1'b1;
          packet.last = 1'b0;
          if (body.size() % 8 != 0 || body.size() < line_fragment_min[p]) begin
            fail($sformatf("line %0d: fragment of %0d bytes, minimum %0d", p, body.size(),
                           line_fragment_min[p]));
          end
        end else begin
          fail($sformatf("line %0d: neither FCS nor mCRC", p));
        end
      end
      default: ;
    endcase
    line_packets[p].push_back(packet);
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_line
    always @(posedge clk) begin
      if (!rst_n[p]) begin
        line_in_packet[p] = 1'b0;
      end else begin
        for (int lane = 0; lane < 8; lane++) begin
          char_t c;
          c = {txc[p][lane], txd[p][8*lane+:8]};
          if (!line_in_packet[p]) begin
            if (c == {1'b1, M_START}) begin
              line_in_packet[p] = 1'b1;
              line_chars[p] = {c};
              line_start_cycle[p] = cycle;
              line_start_lane[p] = lane;
            end
          end else if (c[8]) begin
            if (c[7:0] == M_ERROR && line_error_ends[p] > 0) begin
              line_error_ends[p]--;
              line_frame_open[p] = 1'b0;
            end else begin
              if (c[7:0] != M_TERMINATE) fail($sformatf("line %0d: mPacket ends without terminate", p));
              line_packet(p, line_chars[p], line_start_cycle[p], line_start_lane[p]);
            end
            line_in_packet[p] = 1'b0;
          end else begin
            line_chars[p].push_back(c);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Receive arrival rules of the shared buffer on each port's two channels: one beat a cycle, an
  // idle cycle before a beat that follows an eop or the other channel's beat, and seven beats of
  // a preemptable fragment before an express beat. The empty eop beat of a dropped frame is
  // exempt. A continuation whose first beat comes right after an express frame's eop is the
  // documented exception and is counted, not failed.
  int rule_idle [NUM_PORTS];
  bit rule_last_eop [NUM_PORTS];
  int rule_last_channel [NUM_PORTS];
  bit rule_preempt_open [NUM_PORTS];
  int rule_fragment [NUM_PORTS];
  int known_gap_cases;
  int fewest_fragment_beats;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rules
    always @(posedge clk) begin
      bit express_beat;
      bit preempt_beat;
      int channel;
      bit sop;
      bit eop;
      express_beat = rx_express[p].valid
          && !(rx_express[p].eop && rx_express[p].status.err == RX_ABORT);
      preempt_beat = rx_preempt[p].valid
          && !(rx_preempt[p].eop && rx_preempt[p].status.err == RX_ABORT);
      if (!rst_n[p]) begin
        rule_idle[p] = 1;
        rule_last_eop[p] = 1'b1;
        rule_last_channel[p] = 0;
        rule_preempt_open[p] = 1'b0;
        rule_fragment[p] = 0;
      end else begin
        if (express_beat && preempt_beat) fail($sformatf("port %0d: two receive beats in a cycle", p));
        if (express_beat || preempt_beat) begin
          channel = express_beat ? 0 : 1;
          sop = express_beat ? rx_express[p].sop : rx_preempt[p].sop;
          eop = express_beat ? rx_express[p].eop : rx_preempt[p].eop;
          if ((rule_last_eop[p] || channel != rule_last_channel[p]) && rule_idle[p] < 1) begin
            if (channel == 1 && !sop && rule_last_channel[p] == 0) known_gap_cases++;
            else fail($sformatf("port %0d: receive beat of channel %0d with no idle cycle before it", p,
                                channel));
          end
          if (channel == 0 && rule_preempt_open[p] && rule_last_channel[p] == 1) begin
            if (rule_fragment[p] < 7)
              fail($sformatf("port %0d: express beat after a fragment of %0d beats", p,
                             rule_fragment[p]));
            if (rule_fragment[p] < fewest_fragment_beats) fewest_fragment_beats = rule_fragment[p];
          end
          if (channel == 1) begin
            rule_fragment[p] = (sop || rule_last_channel[p] != 1) ? 1 : rule_fragment[p] + 1;
          end
          rule_last_channel[p] = channel;
          rule_last_eop[p] = eop;
          rule_idle[p] = 0;
        end else begin
          rule_idle[p]++;
        end
        if (rx_preempt[p].valid) rule_preempt_open[p] = !rx_preempt[p].eop;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // counters
  int unsigned count [NUM_PORTS][PORT_CNT_NUM];
  int unsigned irq_count [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_count
    always @(posedge clk) begin
      if (rst_n[p]) begin
        for (int n = 0; n < PORT_CNT_NUM; n++) if (cnt_ev[p].inc[n]) count[p][n]++;
        if (verify_irq[p]) irq_count[p]++;
      end
    end
  end

  function automatic int unsigned counter(input int p, input port_cnt_e n);
    return count[p][n];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // registers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bus_idle
    initial begin
      mm_bus[p].wr_valid = 1'b0;
      mm_bus[p].rd_valid = 1'b0;
      mm_bus[p].wr_addr = '0;
      mm_bus[p].rd_addr = '0;
      mm_bus[p].wr_data = '0;
      mm_bus[p].wr_strb = '0;
    end
  end

  task automatic reg_write(input int p, input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0, input logic [3:0] strobe = 4'hF);
    bit acked;
    bit err;
    @(posedge clk);
    if (p == 0) begin
      mm_bus[0].wr_valid <= 1'b1;
      mm_bus[0].wr_addr <= addr;
      mm_bus[0].wr_data <= data;
      mm_bus[0].wr_strb <= strobe;
      @(posedge clk);
      mm_bus[0].wr_valid <= 1'b0;
      acked = 1'b0;
      while (!acked) begin
        @(posedge clk);
        acked = mm_bus[0].wr_ack;
        err = mm_bus[0].wr_err;
      end
    end else begin
      mm_bus[1].wr_valid <= 1'b1;
      mm_bus[1].wr_addr <= addr;
      mm_bus[1].wr_data <= data;
      mm_bus[1].wr_strb <= strobe;
      @(posedge clk);
      mm_bus[1].wr_valid <= 1'b0;
      acked = 1'b0;
      while (!acked) begin
        @(posedge clk);
        acked = mm_bus[1].wr_ack;
        err = mm_bus[1].wr_err;
      end
    end
    if (err != expect_err) fail($sformatf("port %0d write %03x: error %0b", p, addr, err));
  endtask

  task automatic reg_read(input int p, input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    bit acked;
    bit err;
    @(posedge clk);
    if (p == 0) begin
      mm_bus[0].rd_valid <= 1'b1;
      mm_bus[0].rd_addr <= addr;
      @(posedge clk);
      mm_bus[0].rd_valid <= 1'b0;
      acked = 1'b0;
      while (!acked) begin
        @(posedge clk);
        acked = mm_bus[0].rd_ack;
        err = mm_bus[0].rd_err;
        data = mm_bus[0].rd_data;
      end
    end else begin
      mm_bus[1].rd_valid <= 1'b1;
      mm_bus[1].rd_addr <= addr;
      @(posedge clk);
      mm_bus[1].rd_valid <= 1'b0;
      acked = 1'b0;
      while (!acked) begin
        @(posedge clk);
        acked = mm_bus[1].rd_ack;
        err = mm_bus[1].rd_err;
        data = mm_bus[1].rd_data;
      end
    end
    if (err != expect_err) fail($sformatf("port %0d read %03x: error %0b", p, addr, err));
  endtask

  function automatic int fragment_min(input int add_frag_size);
    int bytes;
    bytes = 64 * (1 + add_frag_size) - 4;
    return (bytes + 7) / 8 * 8;
  endfunction

  task automatic configure(input int p, input bit enable, input bit verify_disable,
                           input int add_frag_size);
    reg_write(p, 12'h000, {23'd0, 1'b1, 2'd0, 2'(add_frag_size), 2'd0, verify_disable, enable});
    line_fragment_min[p] = fragment_min(add_frag_size);
  endtask

  task automatic status_of(input int p, output int verify_status, output bit active);
    logic [31:0] value;
    reg_read(p, 12'h008, value);
    verify_status = int'(value[2:0]);
    active = value[4];
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit = 20000);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 64; i++) begin
      @(posedge clk);
      if (send_queue[0].size() == 0 && send_queue[1].size() == 0 && send_queue[2].size() == 0
          && send_queue[3].size() == 0 && txc[0] == 8'hFF && txc[1] == 8'hFF)
        quiet++;
      else quiet = 0;
    end
    if (quiet < 64) fail("line never went idle");
  endtask

  function automatic void queue_frame(input int source, input bytes_t data, input longint ready);
    frame_c frame;
    frame = new();
    frame.data = data;
    frame.ready_cycle = ready;
    send_queue[source].push_back(frame);
  endfunction

  // every frame sent on a source reached the partner's MAC of the same kind, whole and in order
  task automatic check_delivery(input string phase, input int drops_allowed = 0);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      int sink;
      int dropped;
      sink = s ^ 2;
      dropped = 0;
      while (sent_queue[s].size() > 0) begin
        frame_c frame;
        frame = sent_queue[s].pop_front();
        if (received[sink].size() == 0) begin
          fail($sformatf("%s: source %0d frame of %0d bytes not received", phase, s,
                         frame.data.size()));
          continue;
        end
        if (received[sink][0].err != RX_OK) begin
          dropped++;
          if (dropped > drops_allowed) begin
            fail($sformatf("%s: source %0d frame received with error %s", phase, s,
                           received[sink][0].err.name()));
          end
          void'(received[sink].pop_front());
          continue;
        end
        if (!bytes_equal(frame.data, received[sink][0].data)) begin
          fail($sformatf("%s: source %0d frame of %0d bytes received as %0d bytes", phase, s,
                         frame.data.size(), received[sink][0].data.size()));
        end
        void'(received[sink].pop_front());
      end
      if (received[sink].size() != 0) begin
        fail($sformatf("%s: %0d extra frames at sink %0d, the first of %0d bytes with %s", phase,
                       received[sink].size(), sink, received[sink][0].data.size(),
                       received[sink][0].err.name()));
        received[sink] = {};
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // model transmitter: characters of an mPacket from the standard's format
  function automatic chars_t model_packet(input int kind, input int frame_count,
                                          input int fragment_count, input bytes_t frame_so_far,
                                          input bytes_t data, input bit last, input int lane,
                                          input bit bad_crc = 1'b0, input bit bare = 1'b0);
    chars_t    chars;
    bytes_t    covered;
    bit [31:0] crc;
    if (!bare) for (int i = 0; i < lane; i++) chars.push_back({1'b1, M_IDLE});
    chars.push_back({1'b1, M_START});
    for (int i = 0; i < (kind == K_CONTINUE ? 5 : 6); i++) chars.push_back({1'b0, M_PREAMBLE});
    case (kind)
      K_EXPRESS: chars.push_back({1'b0, M_SFD});
      K_START: chars.push_back({1'b0, M_SMD_S[frame_count]});
      K_CONTINUE: begin
        chars.push_back({1'b0, M_SMD_C[frame_count]});
        chars.push_back({1'b0, M_FRAG[fragment_count]});
      end
      K_VERIFY: chars.push_back({1'b0, M_SMD_V});
      K_RESPOND: chars.push_back({1'b0, M_SMD_R});
      default: chars.push_back({1'b0, 8'h5D});
    endcase
    covered = frame_so_far;
    foreach (data[i]) begin
      chars.push_back({1'b0, data[i]});
      covered.push_back(data[i]);
    end
    crc = crc_of(covered);
    if (!last) crc ^= M_MCRC_XOR;
    if (bad_crc) crc ^= 32'h0100_0000;
    for (int i = 0; i < 4; i++) chars.push_back({1'b0, crc[8*i+:8]});
    chars.push_back({1'b1, M_TERMINATE});
    if (bare) return chars;
    while (chars.size() % 8 != 0 || chars.size() < 8) chars.push_back({1'b1, M_IDLE});
    for (int i = 0; i < 16; i++) chars.push_back({1'b1, M_IDLE});
    return chars;
  endfunction

  task automatic model_send(input int p, input chars_t chars);
    foreach (chars[i]) model_line[p].push_back(chars[i]);
    while (model_line[p].size() > 0) @(posedge clk);
    wait_cycles(8);
  endtask

  // Appends an mPacket made bare to a line of back-to-back mPackets: at least `gap` characters
  // from the last terminate to its start, which goes in `lane` or, for -1, the first lane 0 or 4
  // the gap allows.
  function automatic void line_append(ref chars_t line, input chars_t packet, input int gap,
                                      input int lane);
    int idles;
    idles = line.size() > 0 ? gap - 1 : 0;
    if (lane < 0) begin
      while ((line.size() + idles) % 4 != 0) idles++;
    end else begin
      while ((line.size() + idles) % 8 != lane) idles++;
    end
    repeat (idles) line.push_back({1'b1, M_IDLE});
    foreach (packet[i]) line.push_back(packet[i]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // tests
  int idle_latency;
  int worst_delay [4];
  int corner_delay [4];

  task automatic reset_ports();
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    wait_cycles(4);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    wait_cycles(4);
  endtask

  task automatic expect_status(input int p, input int verify_status, input bit active,
                               input string phase);
    int  status;
    bit  is_active;
    status_of(p, status, is_active);
    if (status != verify_status || is_active != active) begin
      fail($sformatf("%s: port %0d status %0d active %0b, expected %0d %0b", phase, p, status,
                     is_active, verify_status, active));
    end
  endtask

  task automatic count_kind(input int p, input int kind, output int n);
    n = 0;
    foreach (line_packets[p][i]) if (line_packets[p][i].kind == kind) n++;
  endtask

  // verify with a responding partner
  task automatic test_verify();
    int verifies;
    int responds;
    int irq_before;
    line_packets[0] = {};
    line_packets[1] = {};
    irq_before = irq_count[0];
    reg_write(0, 12'h004, VERIFY_TIME);
    reg_write(1, 12'h004, VERIFY_TIME);
    configure(1, 1'b1, 1'b0, 0);
    configure(0, 1'b1, 1'b0, 0);
    wait_cycles(4 * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "verify");
    expect_status(1, ST_SUCCEEDED, 1'b1, "verify");
    count_kind(0, K_VERIFY, verifies);
    count_kind(1, K_RESPOND, responds);
    if (verifies != 1 || responds < 1) fail($sformatf("verify: %0d verify, %0d respond", verifies,
                                                       responds));
    if (irq_count[0] - irq_before != 2) begin
      fail($sformatf("verify: %0d status changes, expected 2 (verifying, succeeded)",
                     irq_count[0] - irq_before));
    end
    $display("verify with a partner: succeeded after 1 verify mPacket");
  endtask

  // a partner with the sublayer off never answers; then a lost verify is retried
  task automatic test_verify_no_partner();
    int verifies;
    longint begin_cycle;
    configure(0, 1'b0, 1'b0, 0);
    configure(1, 1'b0, 1'b0, 0);
    wait_cycles(16);
    line_packets[0] = {};
    begin_cycle = cycle;
    configure(0, 1'b1, 1'b0, 0);
    wait_cycles(2 * VERIFY_TIME * TICK_CYCLES);
    expect_status(0, ST_VERIFYING, 1'b0, "no partner");
    wait_cycles(3 * VERIFY_TIME * TICK_CYCLES);
    expect_status(0, ST_FAILED, 1'b0, "no partner");
    count_kind(0, K_VERIFY, verifies);
    if (verifies != 3) fail($sformatf("no partner: %0d verify mPackets, expected 3", verifies));
    // express and preemptable frames still pass, whole, with the SFD
    queue_frame(0, random_bytes(300), cycle);
    queue_frame(1, random_bytes(500), cycle);
    queue_frame(0, random_bytes(64), cycle + 3);
    wait_idle();
    foreach (line_packets[0][i]) begin
      if (line_packets[0][i].kind == K_START || line_packets[0][i].kind == K_CONTINUE)
        fail("no partner: mPacket with an SMD-S or SMD-C");
    end
    // the partner that never answers: B's enable clear, A's preemptable frames land in B's
    // express MAC as ordinary frames
    for (int s = 0; s < NUM_SOURCES; s++) begin
      while (sent_queue[s].size() > 0) begin
        frame_c frame;
        int     found;
        frame = sent_queue[s].pop_front();
        found = -1;
        foreach (received[2][i]) begin
          if (found < 0 && received[2][i].err == RX_OK && bytes_equal(frame.data, received[2][i].data))
            found = i;
        end
        if (found < 0) fail("no partner: frame lost");
        else received[2].delete(found);
      end
    end
    // the verify mPackets reach the partner's express MAC as preamble errors
    for (int i = received[2].size() - 1; i >= 0; i--) begin
      if (received[2][i].err == RX_PREAMBLE) begin
        received[2].delete(i);
        verifies--;
      end
    end
    if (verifies != 0) fail("no partner: verify mPackets not seen by the partner");
    if (received[2].size() != 0 || received[3].size() != 0) fail("no partner: extra frames");
    $display("verify without a partner: failed after 3 verify mPackets in %0d cycles",
             cycle - begin_cycle);

    // lost verify: the first one is dropped on the line, the second is answered
    line_packets[0] = {};
    configure(0, 1'b0, 1'b0, 0);
    drop_verify[1] = 1;
    configure(1, 1'b1, 1'b0, 0);
    configure(0, 1'b1, 1'b0, 0);
    wait_cycles(3 * VERIFY_TIME * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "lost verify");
    count_kind(0, K_VERIFY, verifies);
    if (verifies != 2) fail($sformatf("lost verify: %0d verify mPackets, expected 2", verifies));
    if (drop_verify[1] != 0) fail("lost verify: nothing dropped");
    $display("lost verify: succeeded after %0d verify mPackets", verifies);

    // verification disabled: active at once
    configure(0, 1'b1, 1'b1, 0);
    wait_cycles(8);
    expect_status(0, ST_DISABLED, 1'b1, "verify disabled");
    configure(0, 1'b1, 1'b0, 0);
    wait_cycles(4 * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "verify again");
  endtask

  // express frame against a preemptable frame at every offset
  // longest wait of an express frame behind a frame that can be cut, from the egress guard band
  function automatic int guard_wait_cycles(input int add_frag_size);
    return 8 * add_frag_size + 18;
  endfunction

  task automatic test_delay_sweep(input int add_frag_size);
    int     lengths[4];
    int     worst;
    int     corner;
    int     min_fragment;
    configure(0, 1'b1, 1'b0, add_frag_size);
    configure(1, 1'b1, 1'b0, add_frag_size);
    wait_cycles(4 * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "sweep");
    check_delivery("before sweep");
    min_fragment = fragment_min(add_frag_size);
    lengths = '{min_fragment + 59, min_fragment + 60, min_fragment + 123, 1500};
    worst = 0;
    corner = -1;
    foreach (lengths[l]) begin
      int span;
      span = (lengths[l] + 7) / 8 + 6;
      for (int offset = -2; offset <= span; offset++) begin
        longint base;
        frame_c express;
        int     delay;
        int     express_index;
        int     start_index;
        line_packets[0] = {};
        base = cycle + 4;
        queue_frame(1, random_bytes(lengths[l]), base);
        queue_frame(0, random_bytes(64 + offset % 7), base + longint'(offset));
        express = send_queue[0][0];
        wait_idle();
        express_index = -1;
        start_index = -1;
        foreach (line_packets[0][i]) begin
          if (line_packets[0][i].kind == K_EXPRESS) express_index = i;
          if (line_packets[0][i].kind == K_START) start_index = i;
        end
        if (express_index < 0 || start_index < 0) begin
          fail("sweep: express or preemptable frame not seen");
          continue;
        end
        delay = int'(line_packets[0][express_index].start_cycle - express.offer_cycle)
            - idle_latency;
        if (delay > worst) worst = delay;
        // The slot with the last byte of the minimum fragment is made min_fragment / 8 cycles
        // after the preamble slot, which is idle_latency cycles before the start character.
        if (l == 3 && express.offer_cycle == line_packets[0][start_index].start_cycle
            - longint'(idle_latency) + longint'(min_fragment) / 8) begin
          corner = delay;
          if (line_packets[0][start_index].last
              || line_packets[0][start_index].data_bytes != min_fragment) begin
            fail($sformatf("sweep: express at the minimum fragment, fragment of %0d bytes",
                           line_packets[0][start_index].data_bytes));
          end
        end
        if (delay > guard_wait_cycles(add_frag_size)) begin
          fail($sformatf("sweep: express delayed %0d cycles behind a %0d-byte frame at offset %0d, over the guard band's %0d",
                         delay, lengths[l], offset, guard_wait_cycles(add_frag_size)));
        end
        if (add_frag_size == 0 && delay > DELAY_TARGET) begin
          fail($sformatf("sweep: express delayed %0d cycles behind a %0d-byte frame at offset %0d",
                         delay, lengths[l], offset));
        end
        check_delivery("sweep");
      end
    end
    worst_delay[add_frag_size] = worst;
    corner_delay[add_frag_size] = corner;
    $display("delay sweep, ADD_FRAG_SIZE %0d: worst preemption delay %0d cycles, %0d at the minimum fragment",
             add_frag_size, worst, corner);
  endtask

  task automatic calibrate();
    frame_c express;
    line_packets[0] = {};
    queue_frame(0, random_bytes(64), cycle + 4);
    express = send_queue[0][0];
    wait_idle();
    idle_latency = int'(line_packets[0][0].start_cycle - express.offer_cycle);
    check_delivery("calibrate");
    $display("idle line: start character %0d cycles after the sop beat is offered", idle_latency);
  endtask

  // random mix of both kinds with hold and release, back to back and from both ports
  task automatic test_random();
    longint base;
    int     frag_tx;
    int     frag_rx;
    int     assembly_ok;
    frag_tx = counter(0, CNT_MM_FRAG_TX);
    frag_rx = counter(1, CNT_MM_FRAG_RX);
    assembly_ok = counter(1, CNT_MM_ASSEMBLY_OK);
    configure(0, 1'b1, 1'b0, 0);
    configure(1, 1'b1, 1'b0, 0);
    base = cycle;
    for (int i = 0; i < 300; i++) begin
      queue_frame(1, random_bytes($urandom_range(60, 1600)), base);
      queue_frame(3, random_bytes($urandom_range(60, 600)), base);
      if (i % 3 == 0) queue_frame(0, random_bytes($urandom_range(60, 200)), base + i * 60);
    end
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          wait_cycles($urandom_range(20, 300));
          hold[0] <= 1'b1;
          wait_cycles($urandom_range(1, 120));
          hold[0] <= 1'b0;
        end
      end
    join_none
    wait_idle(400000);
    disable fork;
    hold[0] <= 1'b0;
    check_delivery("random");
    if (counter(0, CNT_MM_FRAG_TX) - frag_tx != counter(1, CNT_MM_FRAG_RX) - frag_rx)
      fail("random: fragments sent and received differ");
    $display("random: %0d continuation fragments, %0d frames reassembled, %0d holds",
             counter(0, CNT_MM_FRAG_TX) - frag_tx, counter(1, CNT_MM_ASSEMBLY_OK) - assembly_ok,
             counter(0, CNT_MM_HOLD));
    if (counter(1, CNT_MM_ASSEMBLY_OK) == assembly_ok) fail("random: nothing reassembled");
  endtask

  // hold: the preemptable frame stops at the next boundary and nothing starts while held
  task automatic test_hold();
    int holds;
    int packets;
    holds = counter(0, CNT_MM_HOLD);
    line_packets[0] = {};
    queue_frame(1, random_bytes(1000), cycle + 2);
    wait_cycles(20);
    hold[0] <= 1'b1;
    queue_frame(1, random_bytes(200), cycle);
    wait_cycles(400);
    packets = line_packets[0].size();
    if (packets != 1 || line_packets[0][0].last) fail("hold: the frame was not stopped");
    queue_frame(0, random_bytes(100), cycle);
    wait_cycles(100);
    if (line_packets[0].size() != 2 || line_packets[0][1].kind != K_EXPRESS)
      fail("hold: express frame held");
    hold[0] <= 1'b0;
    wait_idle();
    if (counter(0, CNT_MM_HOLD) != holds + 1) fail("hold: MM_HOLD");
    check_delivery("hold");
    $display("hold: preemptable frame stopped after %0d bytes, express frame passed",
             line_packets[0][0].data_bytes);
  endtask

  // A preemptable frame whose meta length is larger than its beats is cut by a hold where the
  // length allows it. Its last fragment would then be 36 bytes, so it is ended by an error
  // character, counted as an underrun and dropped by the partner as a short continuation.
  task automatic test_remainder();
    int underrun;
    int assembly_err;
    frame_c frame;
    underrun = counter(0, CNT_TX_UNDERRUN);
    assembly_err = counter(1, CNT_MM_ASSEMBLY_ERR);
    line_packets[0] = {};
    line_error_ends[0] = 1;
    queue_frame(1, random_bytes(100), cycle + 2);
    frame = send_queue[1][0];
    frame.meta_length = 400;
    wait_cycles(8);
    hold[0] <= 1'b1;
    wait_cycles(60);
    if (line_packets[0].size() != 1 || line_packets[0][0].last || line_packets[0][0].data_bytes != 64)
      fail("remainder: the frame was not cut at 64 bytes");
    hold[0] <= 1'b0;
    wait_idle();
    if (line_error_ends[0] != 0) fail("remainder: the last fragment was not ended by an error");
    if (counter(0, CNT_TX_UNDERRUN) != underrun + 1) fail("remainder: TX_UNDERRUN");
    if (counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1) fail("remainder: partner's MM_ASSEMBLY_ERR");
    if (received[3].size() == 0 || received[3][0].err != RX_ABORT) fail("remainder: partner's drop");
    check_delivery("remainder", 1);
    // a frame whose length is right is cut the same way and arrives whole
    queue_frame(1, random_bytes(124), cycle + 2);
    wait_cycles(8);
    hold[0] <= 1'b1;
    wait_cycles(60);
    hold[0] <= 1'b0;
    wait_idle();
    check_delivery("remainder");
    $display("remainder: a last fragment of 36 bytes ended by an error character");
  endtask

  // receive errors from the model transmitter
  task automatic test_receive_errors();
    bytes_t frame;
    bytes_t first;
    bytes_t second;
    int     assembly_err;
    int     smd_err;
    int     frag_rx;
    int     assembly_ok;
    bytes_t none;
    configure(1, 1'b1, 1'b0, 0);
    wait_idle();
    received[3] = {};
    received[2] = {};

    for (int lane = 0; lane <= 4; lane += 4) begin
      // good: start, express in between, continuation, last
      frame = random_bytes(400);
      first = frame[0:127];
      second = frame[128:255];
      assembly_ok = counter(1, CNT_MM_ASSEMBLY_OK);
      frag_rx = counter(1, CNT_MM_FRAG_RX);
      model_send(1, model_packet(K_START, 2, 0, none, first, 1'b0, lane));
      model_send(1, model_packet(K_EXPRESS, 0, 0, none, frame[0:99], 1'b1, 4 - lane));
      model_send(1, model_packet(K_CONTINUE, 2, 0, first, second, 1'b0, 4 - lane));
      model_send(1, model_packet(K_CONTINUE, 2, 1, frame[0:255], frame[256:399], 1'b1, lane));
      if (received[2].size() != 1 || !bytes_equal(received[2][0].data, frame[0:99]))
        fail("receive: express between fragments");
      if (received[3].size() != 1 || !bytes_equal(received[3][0].data, frame)
          || received[3][0].err != RX_OK)
        fail("receive: reassembled frame");
      if (counter(1, CNT_MM_ASSEMBLY_OK) != assembly_ok + 1) fail("receive: MM_ASSEMBLY_OK");
      if (counter(1, CNT_MM_FRAG_RX) != frag_rx + 2) fail("receive: MM_FRAG_RX");
      received[2] = {};
      received[3] = {};

      // mCRC error in the start fragment: the frame ends with an FCS error
      model_send(1, model_packet(K_START, 3, 0, none, first, 1'b0, lane, 1'b1));
      if (received[3].size() != 1 || received[3][0].err != RX_FCS) fail("receive: mCRC error");
      received[3] = {};
      // the continuation after it finds no open frame
      smd_err = counter(1, CNT_MM_SMD_ERR);
      model_send(1, model_packet(K_CONTINUE, 3, 0, first, second, 1'b1, lane));
      if (received[3].size() != 0) fail("receive: continuation without a start delivered");
      if (counter(1, CNT_MM_SMD_ERR) != smd_err + 1) fail("receive: missing start not counted");

      // fragment count error
      assembly_err = counter(1, CNT_MM_ASSEMBLY_ERR);
      model_send(1, model_packet(K_START, 0, 0, none, first, 1'b0, lane));
      model_send(1, model_packet(K_CONTINUE, 0, 1, first, second, 1'b1, lane));
      if (received[3].size() != 1 || received[3][0].err != RX_ABORT)
        fail("receive: fragment count error not dropped");
      if (counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1)
        fail("receive: fragment count error not counted");
      received[3] = {};

      // frame count error
      model_send(1, model_packet(K_START, 1, 0, none, first, 1'b0, lane));
      model_send(1, model_packet(K_CONTINUE, 2, 0, first, second, 1'b1, lane));
      if (received[3].size() != 1 || received[3][0].err != RX_ABORT)
        fail("receive: frame count error not dropped");
      received[3] = {};

      // a new start while a frame is open
      assembly_err = counter(1, CNT_MM_ASSEMBLY_ERR);
      model_send(1, model_packet(K_START, 1, 0, none, first, 1'b0, lane));
      model_send(1, model_packet(K_START, 2, 0, none, frame, 1'b1, lane));
      if (received[3].size() != 2 || received[3][0].err != RX_ABORT
          || received[3][1].err != RX_OK || !bytes_equal(received[3][1].data, frame))
        fail("receive: start inside an open frame");
      if (counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1) fail("receive: restart not counted");
      received[3] = {};

      // mCRC error in a continuation
      model_send(1, model_packet(K_START, 1, 0, none, first, 1'b0, lane));
      model_send(1, model_packet(K_CONTINUE, 1, 0, first, second, 1'b0, lane, 1'b1));
      if (received[3].size() != 1 || received[3][0].err != RX_FCS)
        fail("receive: continuation mCRC error");
      received[3] = {};

      // unknown SMD
      smd_err = counter(1, CNT_MM_SMD_ERR);
      model_send(1, model_packet(-1, 0, 0, none, first, 1'b1, lane));
      if (counter(1, CNT_MM_SMD_ERR) != smd_err + 1) fail("receive: unknown SMD not counted");
      if (received[2].size() != 0 || received[3].size() != 0) fail("receive: unknown SMD passed");
    end
    $display("receive errors: mCRC, fragment count, frame count, missing start, restart, unknown SMD");
  endtask

  // preemption cleared while a frame waits for its continuation
  task automatic test_disable_open();
    bytes_t frame;
    bytes_t next;
    bytes_t none;
    chars_t packet;
    int     assembly_err;
    int     assembly_ok;
    int     fcs_err;
    int     rx_frames;
    configure(1, 1'b1, 1'b0, 0);
    wait_idle();
    received[3] = {};

    for (int lane = 0; lane <= 4; lane += 4) begin
      frame = random_bytes(400);
      next = random_bytes(300);
      assembly_err = counter(1, CNT_MM_ASSEMBLY_ERR);
      assembly_ok = counter(1, CNT_MM_ASSEMBLY_OK);
      fcs_err = counter(1, CNT_RX_FCS_ERR);
      rx_frames = counter(1, CNT_RX_FRAMES);

      // open frame dropped when preemption goes off
      model_send(1, model_packet(K_START, 1, 0, none, frame[0:127], 1'b0, lane));
      model_send(1, model_packet(K_CONTINUE, 1, 0, frame[0:127], frame[128:255], 1'b0, 4 - lane));
      if (received[3].size() != 0) fail("disable: fragment delivered as a frame");
      configure(1, 1'b0, 1'b0, 0);
      wait_cycles(8);
      // the beats delivered and one byte more, as for any reassembly drop
      if (received[3].size() != 1) fail("disable: open frame not dropped at once");
      else if (received[3][0].err != RX_ABORT || received[3][0].data.size() != 257)
        fail("disable: open frame not ended as a drop");
      else if (!bytes_equal(received[3][0].data[0:255], frame[0:255]))
        fail("disable: beats of the dropped frame");
      if (counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1)
        fail("disable: open frame not counted");
      received[3] = {};

      // the next frame after preemption is set again starts clean
      configure(1, 1'b1, 1'b0, 0);
      wait_cycles(8);
      model_send(1, model_packet(K_START, 2, 0, none, next[0:127], 1'b0, lane));
      model_send(1, model_packet(K_CONTINUE, 2, 0, next[0:127], next[128:299], 1'b1, 4 - lane));
      if (received[3].size() != 1) fail("disable: next frame not received");
      else if (received[3][0].err != RX_OK || !bytes_equal(received[3][0].data, next))
        fail("disable: next frame not received intact");
      if (counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1)
        fail("disable: next frame counted as an assembly error");
      if (counter(1, CNT_MM_ASSEMBLY_OK) != assembly_ok + 1) fail("disable: MM_ASSEMBLY_OK");
      if (counter(1, CNT_RX_FCS_ERR) != fcs_err) fail("disable: FCS error counted");
      if (counter(1, CNT_RX_FRAMES) != rx_frames + 1) fail("disable: RX_FRAMES");
      received[3] = {};

      // a start fragment on the line when preemption goes off runs to its end, where an mCRC
      // drops its frame and an FCS ends it
      for (int last = 0; last <= 1; last++) begin
        assembly_err = counter(1, CNT_MM_ASSEMBLY_ERR);
        rx_frames = counter(1, CNT_RX_FRAMES);
        configure(1, 1'b1, 1'b0, 0);
        wait_cycles(8);
        packet = model_packet(K_START, 3, 0, none, frame, 1'(last), lane);
        foreach (packet[i]) model_line[1].push_back(packet[i]);
        wait_cycles(8);
        configure(1, 1'b0, 1'b0, 0);
        if (model_line[1].size() == 0) fail("disable: register write after the fragment's end");
        while (model_line[1].size() > 0) @(posedge clk);
        wait_cycles(8);
        if (received[3].size() != 1) fail("disable: fragment on the line not ended");
        else if (last == 0 && (received[3][0].err != RX_ABORT
                 || counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1))
          fail("disable: fragment with an mCRC not dropped");
        else if (last == 1 && (received[3][0].err != RX_OK
                 || !bytes_equal(received[3][0].data, frame)
                 || counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err
                 || counter(1, CNT_RX_FRAMES) != rx_frames + 1))
          fail("disable: whole frame on the line not received");
        received[3] = {};
      end
      configure(1, 1'b1, 1'b0, 0);
      wait_cycles(8);
    end
    $display("preemption cleared with an open frame: dropped and counted, next frame intact");
    $display("preemption cleared during a start fragment: dropped at an mCRC, received at an FCS");
  endtask

  // link fault while a preempted frame waits for its continuation
  task automatic test_link_fault();
    int underrun;
    int assembly_err;
    configure(0, 1'b1, 1'b0, 0);
    configure(1, 1'b1, 1'b0, 0);
    wait_cycles(4 * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "fault");
    underrun = counter(0, CNT_TX_UNDERRUN);
    assembly_err = counter(1, CNT_MM_ASSEMBLY_ERR);
    line_packets[0] = {};
    queue_frame(1, random_bytes(1200), cycle + 2);
    // express frames one after the other keep the preempted frame waiting
    for (int i = 0; i < 6; i++) queue_frame(0, random_bytes(1000), cycle + 30);
    wait_cycles(60);
    send_fault[0] = 1'b1;
    wait_cycles(40);
    send_fault[0] = 1'b0;
    wait_cycles(20);
    line_frame_open[0] = 1'b0;
    wait_idle();
    wait_cycles(200);
    if (counter(0, CNT_TX_UNDERRUN) != underrun + 1) fail("fault: preempted frame not counted");
    if (counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1)
      fail("fault: partner's open frame not dropped");
    // the preempted frame is not delivered; the express frames are
    if (sent_queue[1].size() != 1 || received[3].size() != 1 || received[3][0].err != RX_ABORT)
      fail("fault: preempted frame outcome");
    sent_queue[1] = {};
    received[3] = {};
    check_delivery("fault");
    wait_cycles(4 * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "after fault");
    queue_frame(1, random_bytes(700), cycle + 2);
    queue_frame(0, random_bytes(100), cycle + 30);
    wait_idle();
    check_delivery("after fault");
    $display("link fault with a preempted frame: dropped on both sides and counted");
  endtask

  // reset of the transmitting port while a preempted frame waits
  task automatic test_reset();
    int assembly_err;
    configure(0, 1'b1, 1'b0, 0);
    configure(1, 1'b1, 1'b0, 0);
    wait_cycles(4 * TICK_CYCLES);
    assembly_err = counter(1, CNT_MM_ASSEMBLY_ERR);
    queue_frame(1, random_bytes(1200), cycle + 2);
    for (int i = 0; i < 4; i++) queue_frame(0, random_bytes(1000), cycle + 30);
    wait_cycles(80);
    rst_n[0] = 1'b0;
    send_queue[0] = {};
    send_queue[1] = {};
    sent_queue[0] = {};
    sent_queue[1] = {};
    wait_cycles(4);
    rst_n[0] = 1'b1;
    line_expect_count[0] = 0;
    line_frame_open[0] = 1'b0;
    wait_cycles(4);
    received[2] = {};
    configure(0, 1'b1, 1'b0, 0);
    wait_cycles(4 * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "after reset");
    queue_frame(1, random_bytes(300), cycle + 2);
    wait_idle();
    if (counter(1, CNT_MM_ASSEMBLY_ERR) != assembly_err + 1)
      fail("reset: partner's open frame not dropped at the next start");
    if (received[3].size() != 2 || received[3][0].err != RX_ABORT) fail("reset: outcome");
    else void'(received[3].pop_front());
    received[2] = {};
    check_delivery("reset");
    $display("reset with a preempted frame: partner drops it at the next start fragment");
  endtask

  // random fragment streams from the model transmitter, with errors, against a receiver model
  typedef struct {
    int     kind;
    int     frame_count;
    int     fragment_count;
    bytes_t sent_before;
    bytes_t data;
    bit     last;
    bit     bad_crc;
    int     lane;
  } model_packet_t;

  task automatic test_receive_random();
    model_packet_t packets[$];
    rx_frame_t     expect_preempt[$];
    bytes_t        expect_express[$];
    int            expect_count [PORT_CNT_NUM];
    int            base [PORT_CNT_NUM];
    int            frame_count;
    bit            open;
    int            open_count;
    int            open_next;
    bytes_t        open_bytes;
    bytes_t        none;

    configure(1, 1'b1, 1'b0, 0);
    wait_idle();
    received[2] = {};
    received[3] = {};
    foreach (base[n]) base[n] = count[1][n];
    foreach (expect_count[n]) expect_count[n] = 0;

    // sender: frames cut at random octets the standard allows, express frames between, some
    // errors
    frame_count = 0;
    for (int f = 0; f < 200; f++) begin
      bytes_t frame;
      int     position;
      int     fragment;
      int     error_kind;
      int     error_packet;
      int     first_packet;
      frame = random_bytes($urandom_range(60, 1200));
      position = 0;
      fragment = 0;
      first_packet = packets.size();
      while (1) begin
        model_packet_t packet;
        int cut;
        cut = frame.size();
        if ($urandom_range(0, 1) == 1 && frame.size() - position >= 120) begin
          cut = position + $urandom_range(60, frame.size() - position - 60);
        end
        packet.kind = fragment == 0 ? K_START : K_CONTINUE;
        packet.frame_count = frame_count;
        packet.fragment_count = (fragment - 1) % 4;
        packet.sent_before = position == 0 ? none : frame[0:position-1];
        packet.data = frame[position:cut-1];
        packet.last = cut == frame.size();
        packet.bad_crc = 1'b0;
        packet.lane = 4 * $urandom_range(0, 1);
        packets.push_back(packet);
        if ($urandom_range(0, 3) == 0) begin
          model_packet_t express;
          express.kind = K_EXPRESS;
          express.sent_before = none;
          express.data = random_bytes($urandom_range(60, 200));
          express.last = 1'b1;
          express.bad_crc = 1'b0;
          express.lane = 4 * $urandom_range(0, 1);
          packets.push_back(express);
        end
        if (packet.last) break;
        position = cut;
        fragment++;
      end
      frame_count = (frame_count + 1) % 4;

      // one error in about one frame of seven: a bad CRC, a wrong fragment or frame count, a
      // lost mPacket, or a first fragment under 60 bytes
      error_kind = $urandom_range(0, 35);
      if (error_kind == 4 && packets[first_packet].kind == K_START && !packets[first_packet].last)
      begin
        int shorter;
        shorter = $urandom_range(1, 59);
        for (int i = first_packet + 1; i < packets.size(); i++) begin
          if (packets[i].kind == K_CONTINUE) begin
            packets[i].sent_before = packets[first_packet].data[0:shorter-1];
            packets[i].data = {packets[first_packet].data[shorter:packets[first_packet].data.size()-1],
                               packets[i].data};
            break;
          end
        end
        packets[first_packet].data = packets[first_packet].data[0:shorter-1];
      end
      error_packet = $urandom_range(first_packet, packets.size() - 1);
      if (packets[error_packet].kind != K_EXPRESS) begin
        case (error_kind)
          0: packets[error_packet].bad_crc = 1'b1;
          1: packets[error_packet].fragment_count = (packets[error_packet].fragment_count + 1) % 4;
          2: packets[error_packet].frame_count = (packets[error_packet].frame_count + 2) % 4;
          3: packets.delete(error_packet);
          default: ;
        endcase
      end
    end

    // receiver model, from the delimiter rules of the interface reference
    open = 1'b0;
    foreach (packets[i]) begin
      model_packet_t packet;
      rx_frame_t     frame;
      packet = packets[i];
      if (packet.kind == K_EXPRESS) begin
        expect_express.push_back(packet.data);
        continue;
      end
      if (packet.kind == K_START) begin
        if (open) begin
          frame.err = RX_ABORT;
          expect_preempt.push_back(frame);
          expect_count[CNT_MM_ASSEMBLY_ERR]++;
        end
        open = 1'b1;
        open_count = packet.frame_count;
        open_next = 0;
        open_bytes = {};
      end else begin
        // a continuation whose fragment count code is not one of the four is a mismatch too
        if (!open) begin
          expect_count[CNT_MM_SMD_ERR]++;
          continue;
        end
        if (packet.frame_count != open_count || packet.fragment_count != open_next) begin
          frame.err = RX_ABORT;
          expect_preempt.push_back(frame);
          expect_count[CNT_MM_ASSEMBLY_ERR]++;
          open = 1'b0;
          continue;
        end
        expect_count[CNT_MM_FRAG_RX]++;
        open_next = (open_next + 1) % 4;
      end
      foreach (packet.data[k]) open_bytes.push_back(packet.data[k]);
      if (packet.data.size() < 60
          && (packet.kind == K_CONTINUE || (!packet.last && !packet.bad_crc))) begin
        frame.err = RX_ABORT;
        expect_preempt.push_back(frame);
        expect_count[CNT_MM_ASSEMBLY_ERR]++;
        open = 1'b0;
      end else if (packet.bad_crc) begin
        frame.err = RX_FCS;
        expect_preempt.push_back(frame);
        open = 1'b0;
      end else if (packet.last) begin
        frame.err = RX_OK;
        frame.data = open_bytes;
        expect_preempt.push_back(frame);
        if (packet.kind == K_CONTINUE) expect_count[CNT_MM_ASSEMBLY_OK]++;
        open = 1'b0;
      end
    end

    foreach (packets[i]) begin
      model_send(1, model_packet(packets[i].kind, packets[i].frame_count,
                                 packets[i].fragment_count, packets[i].sent_before, packets[i].data,
                                 packets[i].last, packets[i].lane, packets[i].bad_crc));
    end

    if (received[2].size() != expect_express.size())
      fail($sformatf("receive random: %0d express frames, expected %0d", received[2].size(),
                     expect_express.size()));
    foreach (expect_express[i]) begin
      if (i < received[2].size() && !bytes_equal(received[2][i].data, expect_express[i]))
        fail($sformatf("receive random: express frame %0d differs", i));
    end
    if (received[3].size() != expect_preempt.size())
      fail($sformatf("receive random: %0d preemptable frames, expected %0d", received[3].size(),
                     expect_preempt.size()));
    foreach (expect_preempt[i]) begin
      if (i < received[3].size()) begin
        if (received[3][i].err != expect_preempt[i].err)
          fail($sformatf("receive random: preemptable frame %0d with %s, expected %s", i,
                         received[3][i].err.name(), expect_preempt[i].err.name()));
        else if (expect_preempt[i].err == RX_OK
                 && !bytes_equal(received[3][i].data, expect_preempt[i].data))
          fail($sformatf("receive random: preemptable frame %0d differs", i));
      end
    end
    foreach (expect_count[n]) begin
      if (5'(n) inside {CNT_MM_ASSEMBLY_ERR, CNT_MM_SMD_ERR, CNT_MM_ASSEMBLY_OK, CNT_MM_FRAG_RX}
          && count[1][n] - base[n] != expect_count[n])
        fail($sformatf("receive random: counter %0d moved by %0d, expected %0d", n,
                       count[1][n] - base[n], expect_count[n]));
    end
    received[2] = {};
    received[3] = {};
    $display("receive random: %0d mPackets, %0d preemptable frames (%0d reassembled, %0d dropped in reassembly)",
             packets.size(), expect_preempt.size(), expect_count[CNT_MM_ASSEMBLY_OK],
             expect_count[CNT_MM_ASSEMBLY_ERR]);
  endtask

  // Frames cut at every octet the standard allows: a first fragment of 60 to 75 bytes, a second
  // of 60 to 67 and a last of 60 to 67, so every residue meets every start lane and every last
  // lane, in both start lanes. An express frame sits in each gap, and the gaps are the
  // shortest the receive rules allow or nine bytes.
  task automatic test_receive_cuts();
    bytes_t expect_preempt[$];
    bytes_t expect_express[$];
    int     base [PORT_CNT_NUM];
    int     frames;
    int     frame_count;
    bytes_t none;

    configure(1, 1'b1, 1'b0, 0);
    wait_idle();
    received[2] = {};
    received[3] = {};
    foreach (base[n]) base[n] = count[1][n];
    frames = 0;
    frame_count = 0;
    for (int first_lane = 0; first_lane <= 4; first_lane += 4) begin
      for (int first = 60; first < 76; first++) begin
        chars_t line;
        for (int second = 60; second < 68; second++) begin
          for (int last = 60; last < 68; last++) begin
            bytes_t frame;
            bytes_t express;
            int     gap;
            frame = random_bytes(first + second + last);
            gap = (first + second + last) % 2 == 0 ? 5 : 9;
            line_append(line, model_packet(K_START, frame_count, 0, none, frame[0:first-1], 1'b0, 0,
                                           1'b0, 1'b1), 12, first_lane);
            express = random_bytes(60 + (second + last) % 8);
            expect_express.push_back(express);
            line_append(line, model_packet(K_EXPRESS, 0, 0, none, express, 1'b1, 0, 1'b0, 1'b1), 5,
                        -1);
            line_append(line, model_packet(K_CONTINUE, frame_count, 0, frame[0:first-1],
                                           frame[first:first+second-1], 1'b0, 0, 1'b0, 1'b1),
                        gap, -1);
            express = random_bytes(60 + (first + last) % 8);
            expect_express.push_back(express);
            line_append(line, model_packet(K_EXPRESS, 0, 0, none, express, 1'b1, 0, 1'b0, 1'b1), 5,
                        -1);
            line_append(line, model_packet(K_CONTINUE, frame_count, 1, frame[0:first+second-1],
                                           frame[first+second:frame.size()-1], 1'b1, 0, 1'b0,
                                           1'b1), gap, (last % 2) * 4);
            expect_preempt.push_back(frame);
            frame_count = (frame_count + 1) % 4;
            frames++;
          end
        end
        repeat (16) line.push_back({1'b1, M_IDLE});
        model_send(1, line);
      end
    end

    if (received[2].size() != expect_express.size())
      fail($sformatf("cuts: %0d express frames, expected %0d", received[2].size(),
                     expect_express.size()));
    foreach (expect_express[i]) begin
      if (i < received[2].size() && (received[2][i].err != RX_OK
          || !bytes_equal(received[2][i].data, expect_express[i])))
        fail($sformatf("cuts: express frame %0d differs", i));
    end
    if (received[3].size() != expect_preempt.size())
      fail($sformatf("cuts: %0d preemptable frames, expected %0d", received[3].size(),
                     expect_preempt.size()));
    foreach (expect_preempt[i]) begin
      if (i < received[3].size() && (received[3][i].err != RX_OK
          || !bytes_equal(received[3][i].data, expect_preempt[i])))
        fail($sformatf("cuts: preemptable frame %0d received as %0d bytes with %s, expected %0d",
                       i, received[3][i].data.size(), received[3][i].err.name(),
                       expect_preempt[i].size()));
    end
    if (count[1][CNT_MM_FRAG_RX] - base[CNT_MM_FRAG_RX] != 2 * frames) fail("cuts: MM_FRAG_RX");
    if (count[1][CNT_MM_ASSEMBLY_OK] - base[CNT_MM_ASSEMBLY_OK] != frames) fail("cuts: MM_ASSEMBLY_OK");
    if (count[1][CNT_MM_ASSEMBLY_ERR] != base[CNT_MM_ASSEMBLY_ERR]
        || count[1][CNT_MM_SMD_ERR] != base[CNT_MM_SMD_ERR]
        || count[1][CNT_RX_FCS_ERR] != base[CNT_RX_FCS_ERR])
      fail("cuts: error counters moved");
    if (count[1][CNT_RX_FRAMES] - base[CNT_RX_FRAMES] != 3 * frames) fail("cuts: RX_FRAMES");
    received[2] = {};
    received[3] = {};
    $display("cuts: %0d frames cut at every octet from 60 bytes, each received whole", frames);
  endtask

  // cases found by the protocol model of the link
  task automatic wait_for_packet(input int p, input int kind, output longint at_cycle);
    at_cycle = -1;
    for (int i = 0; i < 20000 && at_cycle < 0; i++) begin
      @(posedge clk);
      foreach (line_packets[p][k]) if (line_packets[p][k].kind == kind) at_cycle = line_packets[p][k].start_cycle;
    end
    if (at_cycle < 0) fail("model cases: mPacket never sent");
  endtask

  task automatic test_model_cases();
    longint verify_cycle;
    int     verifies;
    int     express_index;
    int     start_index;
    int     counts_before [PORT_CNT_NUM];
    bytes_t none;
    bytes_t zeros;
    for (int i = 0; i < 60; i++) zeros.push_back(8'h00);

    // respond after a verify timeout: the retry is held back by express frames, and a respond
    // arriving then still succeeds
    configure(0, 1'b0, 1'b0, 0);
    configure(1, 1'b0, 1'b0, 0);
    wait_idle();
    received[2] = {};
    line_packets[0] = {};
    configure(0, 1'b1, 1'b0, 0);
    wait_for_packet(0, K_VERIFY, verify_cycle);
    for (int i = 0; i < 24; i++) queue_frame(0, random_bytes(1500), verify_cycle + 1500);
    wait_cycles(VERIFY_TIME * TICK_CYCLES + TICK_CYCLES + 200);
    expect_status(0, ST_VERIFYING, 1'b0, "respond after timeout");
    model_send(0, model_packet(K_RESPOND, 0, 0, none, zeros, 1'b0, 0));
    expect_status(0, ST_SUCCEEDED, 1'b1, "respond after timeout");
    wait_idle();
    count_kind(0, K_VERIFY, verifies);
    if (verifies != 1) fail($sformatf("respond after timeout: %0d verify mPackets", verifies));
    sent_queue[0] = {};
    received[2] = {};
    $display("model case: respond after a verify timeout succeeds");

    // respond after the last attempt: failure holds
    configure(0, 1'b0, 1'b0, 0);
    wait_cycles(8);
    configure(0, 1'b1, 1'b0, 0);
    wait_cycles(4 * VERIFY_TIME * TICK_CYCLES + 3 * TICK_CYCLES);
    expect_status(0, ST_FAILED, 1'b0, "respond after the last attempt");
    model_send(0, model_packet(K_RESPOND, 0, 0, none, zeros, 1'b0, 4));
    expect_status(0, ST_FAILED, 1'b0, "respond after the last attempt");
    received[2] = {};
    $display("model case: respond after the last attempt is ignored");

    // express frame after a failed verification waits for the whole preemptable frame
    line_packets[0] = {};
    queue_frame(1, random_bytes(1500), cycle + 2);
    queue_frame(0, random_bytes(64), cycle + 12);
    wait_idle();
    if (line_packets[0].size() != 2 || line_packets[0][0].kind != K_EXPRESS
        || line_packets[0][0].data_bytes != 1500 || line_packets[0][1].data_bytes != 64)
      fail("express after failed verification: not sent after the whole frame");
    for (int s = 0; s < 2; s++) begin
      while (sent_queue[s].size() > 0) begin
        frame_c frame;
        int     found;
        frame = sent_queue[s].pop_front();
        found = -1;
        foreach (received[2][i]) if (found < 0 && bytes_equal(received[2][i].data, frame.data)) found = i;
        if (found < 0) fail("express after failed verification: frame lost");
        else received[2].delete(found);
      end
    end
    $display("model case: express frame after a failed verification waits for the whole frame");

    // every mPacket of a frame lost: nothing counted
    configure(1, 1'b1, 1'b0, 0);
    configure(0, 1'b0, 1'b0, 0);
    wait_cycles(8);
    configure(0, 1'b1, 1'b0, 0);
    wait_cycles(4 * TICK_CYCLES);
    expect_status(0, ST_SUCCEEDED, 1'b1, "frame lost");
    // B's verify reached A's express MAC as a preamble error while A's sublayer was off
    if (received[0].size() != 1 || received[0][0].err != RX_PREAMBLE) fail("frame lost: B's verify");
    received[0] = {};
    foreach (counts_before[n]) counts_before[n] = count[1][n];
    drop_start[1] = 1;
    queue_frame(1, random_bytes(100), cycle + 2);
    wait_idle();
    drop_start[1] = 1;
    drop_continue[1] = 1;
    queue_frame(1, random_bytes(300), cycle + 2);
    queue_frame(0, random_bytes(64), cycle + 14);
    wait_idle();
    if (drop_start[1] != 0 || drop_continue[1] != 0) fail("frame lost: nothing dropped");
    foreach (counts_before[n]) begin
      if (n != int'(CNT_RX_FRAMES) && n != int'(CNT_RX_BYTES) && count[1][n] != counts_before[n])
        fail($sformatf("frame lost: counter %0d moved", n));
    end
    if (received[3].size() != 0) fail("frame lost: something delivered");
    sent_queue[1] = {};
    check_delivery("frame lost");

    // last fragment lost: the frame stays open until the next start fragment
    drop_continue[1] = 1;
    queue_frame(1, random_bytes(300), cycle + 2);
    queue_frame(0, random_bytes(64), cycle + 14);
    wait_idle();
    if (count[1][CNT_MM_ASSEMBLY_ERR] != counts_before[CNT_MM_ASSEMBLY_ERR] || received[3].size() != 0)
      fail("last fragment lost: counted before the next fragment");
    void'(sent_queue[1].pop_front());
    queue_frame(1, random_bytes(200), cycle + 2);
    wait_idle();
    if (count[1][CNT_MM_ASSEMBLY_ERR] != counts_before[CNT_MM_ASSEMBLY_ERR] + 1)
      fail("last fragment lost: not counted at the next start");
    if (received[3].size() > 0 && received[3][0].err == RX_ABORT) void'(received[3].pop_front());
    else fail("last fragment lost: open frame not dropped");
    check_delivery("last fragment lost");
    $display("model cases: a frame lost whole counts nothing, a lost last fragment counts at the next start");
  endtask

  task automatic test_registers();
    logic [31:0] value;
    for (int p = 0; p < NUM_PORTS; p++) begin
      reg_read(p, 12'h004, value);
      reg_write(p, 12'h004, 32'd77);
      reg_read(p, 12'h004, value);
      if (value != 32'd77) fail("registers: MM_VERIFY_TIME");
      reg_write(p, 12'h00C, 32'd1, 1'b1);
      reg_read(p, 12'h010, value, 1'b1);
      // offsets above the region's first 256 bytes and the read-only status
      reg_write(p, 12'h104, 32'd5, 1'b1);
      reg_read(p, 12'h108, value, 1'b1);
      reg_write(p, 12'h008, 32'hFFFF_FFFF);
      reg_read(p, 12'h008, value);
      if (value != 32'd0) fail("registers: MM_STATUS after a write");
      // byte strobes: the low byte holds the enables and ADD_FRAG_SIZE, the next FAST_TIMER
      reg_write(p, 12'h000, 32'h0000_0133, 1'b0, 4'b0010);
      reg_read(p, 12'h000, value);
      if (value != 32'h0000_0100) fail($sformatf("registers: MM_CTRL %08x after byte 1", value));
      reg_write(p, 12'h000, 32'h0000_0032, 1'b0, 4'b0001);
      reg_read(p, 12'h000, value);
      if (value != 32'h0000_0132) fail($sformatf("registers: MM_CTRL %08x after byte 0", value));
      reg_write(p, 12'h004, 32'h0000_0009, 1'b0, 4'b1110);
      reg_read(p, 12'h004, value);
      if (value != 32'd77) fail("registers: MM_VERIFY_TIME written without its byte");
      reg_write(p, 12'h000, 32'h0000_0100);
      reg_write(p, 12'h004, VERIFY_TIME);
    end
  endtask

  // Verify and respond mPackets from the model transmitter into each port, in both lanes:
  // a valid verify is answered, and one with a wrong byte, a wrong mCRC, 59 or 61 bytes, or
  // a control character in its body, or a wrong preamble byte is not. A respond ends VERIFYING
  // in either lane.
  task automatic test_verify_receive();
    bytes_t zeros;
    bytes_t none;
    bytes_t bad;
    chars_t packet;
    int     responds;
    for (int i = 0; i < 60; i++) zeros.push_back(8'h00);
    for (int p = 0; p < NUM_PORTS; p++) begin
      configure(p, 1'b1, 1'b1, 0);
      wait_idle();
      for (int lane = 0; lane <= 4; lane += 4) begin
        line_packets[p] = {};
        model_send(p, model_packet(K_VERIFY, 0, 0, none, zeros, 1'b0, lane));
        wait_cycles(40);
        count_kind(p, K_RESPOND, responds);
        if (responds != 1) fail($sformatf("verify receive: port %0d lane %0d, %0d responds", p, lane,
                                          responds));
        line_packets[p] = {};
        bad = zeros;
        bad[$urandom_range(0, 59)] = 8'h01;
        model_send(p, model_packet(K_VERIFY, 0, 0, none, bad, 1'b0, lane));
        model_send(p, model_packet(K_VERIFY, 0, 0, none, zeros, 1'b0, lane, 1'b1));
        model_send(p, model_packet(K_VERIFY, 0, 0, none, zeros[0:58], 1'b0, lane));
        bad = zeros;
        bad.push_back(8'h00);
        model_send(p, model_packet(K_VERIFY, 0, 0, none, bad, 1'b0, lane));
        packet = model_packet(K_RESPOND, 0, 0, none, zeros, 1'b0, lane);
        packet[lane + 20] = {1'b1, M_ERROR};
        model_send(p, packet);
        packet = model_packet(K_VERIFY, 0, 0, none, zeros, 1'b0, lane);
        packet[lane + 6] = {1'b0, 8'h54};
        model_send(p, packet);
        wait_cycles(40);
        count_kind(p, K_RESPOND, responds);
        if (responds != 0) fail($sformatf("verify receive: port %0d lane %0d, %0d responds to bad verifies",
                                          p, lane, responds));
      end
      // a respond in either lane ends VERIFYING; the partner of this port stays off meanwhile
      for (int lane = 0; lane <= 4; lane += 4) begin
        configure(1 - p, 1'b0, 1'b0, 0);
        configure(p, 1'b0, 1'b0, 0);
        wait_idle();
        reg_write(p, 12'h004, 32'd100);
        configure(p, 1'b1, 1'b0, 0);
        wait_cycles(200);
        expect_status(p, ST_VERIFYING, 1'b0, "respond in a lane");
        model_send(p, model_packet(K_RESPOND, 0, 0, none, zeros, 1'b0, lane));
        expect_status(p, ST_SUCCEEDED, 1'b1, "respond in a lane");
        reg_write(p, 12'h004, VERIFY_TIME);
      end
      configure(p, 1'b0, 1'b0, 0);
      wait_idle();
      received[0] = {};
      received[2] = {};
    end
    $display("verify receive: valid verify and respond mPackets taken in both lanes, six bad ones ignored");
  endtask

  initial begin
    errors = 0;
    stamps_checked = 0;
    known_gap_cases = 0;
    fewest_fragment_beats = 1000;
    init_done = 1'b0;
    cfg = '0;
    cfg.rx_enable = 1'b1;
    cfg.tx_enable = 1'b1;
    cfg.max_frame = LEN_W'(2000);
    hold[0] = 1'b0;
    hold[1] = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      drop_verify[p] = 0;
      drop_start[p] = 0;
      drop_continue[p] = 0;
      send_fault[p] = 1'b0;
      blanking[p] = 1'b0;
      line_expect_count[p] = 0;
      line_error_ends[p] = 0;
      high_start_at[p] = -1;
      line_start_at[p][0] = -1;
      line_start_at[p][1] = -1;
      line_frame_open[p] = 1'b0;
      line_fragment_min[p] = fragment_min(0);
    end
    reset_ports();
    init_done = 1'b1;
    wait_cycles(8);

    test_registers();
    calibrate();
    test_verify_receive();
    test_verify();
    test_verify_no_partner();
    for (int a = 0; a < 4; a++) test_delay_sweep(a);
    configure(0, 1'b1, 1'b0, 0);
    test_hold();
    test_remainder();
    test_random();
    test_receive_errors();
    test_disable_open();
    test_receive_cuts();
    test_receive_random();
    test_model_cases();
    test_link_fault();
    test_reset();

    if (errors == 0) begin
      $display("preemption delay target %0d cycles at ADD_FRAG_SIZE 0: worst %0d", DELAY_TARGET,
               worst_delay[0]);
      $display("receive: %0d stamps checked, fewest preemptable beats before an express beat %0d",
               stamps_checked, fewest_fragment_beats);
      $display("receive: %0d continuations with no idle cycle after an express frame",
               known_gap_cases);
      $display("PASS tb_nt_mm");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_nt_mm: %0d errors", errors);
    end
  end

endmodule
