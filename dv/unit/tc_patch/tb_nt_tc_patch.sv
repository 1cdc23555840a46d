module tb_nt_tc_patch;
  import nt_pkg::*;
  import nt_mm_pkg::*;
  import nt_mac_pkg::*;

  import "DPI-C" function int unsigned tb_crc32_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int FRAMES = 1500;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int PATHS = 2;
  localparam int PATH_STAGE = 0;
  localparam int PATH_LINE = 1;
  localparam int MIN_FRAME = 60;
  // the last frames meet the stage path with a fixed elapsed count and no offset
  localparam int FOLD_FRAMES = 100;
  localparam logic [47:0] FOLD_ELAPSED = 48'h1234_5678_9ABC;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    ENCAP_NONE,
    ENCAP_ETHERNET,
    ENCAP_IPV4,
    ENCAP_IPV6
  } encap_e;

  class frame_c;
    bytes_t   data;
    tx_meta_t meta;
    encap_e   encap;
    int       ip_pos;
    int       udp_pos;
    int       tags;
    bit       rtag;
  endclass

  frame_c frames[FRAMES];

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  // case counts, each must be met
  int     seen_type          [16] = '{default: 0};
  int     seen_encap         [4] = '{default: 0};
  int     seen_tags          [3] = '{default: 0};
  int     seen_lane          [2] = '{default: 0};
  int     seen_ipv4_trailer = 0;
  int     seen_ipv4_zero_sum = 0;
  int     seen_ipv4_bare = 0;
  int     seen_ipv6_trailer = 0;
  int     seen_ipv6_bare = 0;
  int     seen_odd_length = 0;
  int     seen_two_step = 0;
  int     seen_directed = 0;
  int     seen_long_carry = 0;
  int     seen_negative = 0;
  int     seen_wrap = 0;
  int     seen_back_to_back = 0;
  int     seen_odd_place = 0;
  int     seen_second_fold = 0;
  int     seen_cut [4] = '{default: 0};
  int     seen_cut_checksum = 0;

  // streams
  nt_stream_if in_stream[PATHS] ();
  nt_stream_if out_stream[PATHS] ();

  logic        stage_start;
  logic        line_start;
  logic [47:0] stage_elapsed;
  logic [47:0] line_elapsed;
  logic [31:0] stage_offset_now;
  logic [31:0] line_offset_now;
  logic        stage_no_update;
  logic        line_no_update;
  logic        dut_no_update[PATHS];

  for (genvar path = 0; path < PATHS; path++) begin : g_dut
    nt_tc_patch u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .in           (in_stream[path].sink),
        .out          (out_stream[path].source),
        .mac_start    (path == PATH_STAGE ? stage_start : line_start),
        .start_elapsed(path == PATH_STAGE ? stage_elapsed : line_elapsed),
        .tx_ts_offset (path == PATH_STAGE ? stage_offset_now : line_offset_now),
        .no_update    (dut_no_update[path])
    );
  end

  assign stage_no_update = dut_no_update[PATH_STAGE];
  assign line_no_update = dut_no_update[PATH_LINE];

  nt_tc_bind binds ();

  // the line path ends in a transmit MAC
  logic            mac_hold;
  logic     [63:0] line_txd;
  logic     [ 7:0] line_txc;
  tx_pace_t        line_pace;
  logic            unused_mac;
  logic            mac_busy;
  logic            mac_request;
  logic            mac_waiting;
  logic            mac_frame_begin;
  logic            mac_resume_begin;
  logic            mac_control_begin;
  logic            mac_suspended;
  logic            mac_on_line;
  logic            mac_ts_valid;
  logic     [ 7:0] mac_ts_tag;
  ptp_time_t       mac_ts;
  port_cnt_ev_t    mac_cnt_ev;

  nt_mac_tx u_mac (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx             (out_stream[PATH_LINE].sink),
      .stamp_time     ('0),
      .tx_enable      (1'b1),
      .local_fault    (1'b0),
      .remote_fault   (1'b0),
      .hold           (mac_hold),
      .frame_hold     (1'b0),
      .merge_frame    (1'b0),
      .start_smd      (SFD),
      .resume_code    (16'd0),
      .cut_request    (1'b0),
      .add_frag_size  (2'd0),
      .control_request(1'b0),
      .control_smd    (SMD_V),
      .pace_in        ('0),
      .pace_out       (line_pace),
      .busy           (mac_busy),
      .start_request  (mac_request),
      .start          (line_start),
      .waiting        (mac_waiting),
      .frame_begin    (mac_frame_begin),
      .resume_begin   (mac_resume_begin),
      .control_begin  (mac_control_begin),
      .suspended      (mac_suspended),
      .line_txd       (line_txd),
      .line_txc       (line_txc),
      .on_line        (mac_on_line),
      .ts_valid       (mac_ts_valid),
      .ts_tag         (mac_ts_tag),
      .ts             (mac_ts),
      .cnt_ev         (mac_cnt_ev)
  );

  assign unused_mac = ^{line_pace, mac_busy, mac_request, mac_waiting, mac_frame_begin,
      mac_resume_begin, mac_control_begin, mac_suspended, mac_on_line, mac_ts_valid, mac_ts_tag,
      mac_ts, mac_cnt_ev};

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // frame building
  function automatic void put16(ref bytes_t data, input int pos, input int value);
    data[pos] = 8'(value >> 8);
    data[pos+1] = 8'(value);
  endfunction

  function automatic int get16(const ref bytes_t data, input int pos);
    return int'({data[pos], data[pos+1]});
  endfunction

  function automatic longint unsigned get64(const ref bytes_t data, input int pos);
    longint unsigned value = 0;
    for (int octet = 0; octet < 8; octet++) value = (value << 8) | longint'(data[pos+octet]);
    return value;
  endfunction

  function automatic void put64(ref bytes_t data, input int pos, input longint unsigned value);
    for (int octet = 0; octet < 8; octet++) data[pos+octet] = 8'(value >> (8 * (7 - octet)));
  endfunction

  // ones' complement sum of a byte run, odd length padded with zero
  function automatic int unsigned sum16(const ref bytes_t data, input int pos, input int length,
                                        input int unsigned start);
    int unsigned sum = start;
    for (int index = 0; index < length; index += 2) begin
      sum += 32'({data[pos+index], (index + 1 < length) ? data[pos+index+1] : 8'h00});
    end
    return sum;
  endfunction

  function automatic int unsigned fold16(input int unsigned sum);
    while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  // pseudo-header, UDP header and payload, checksum field included
  function automatic int unsigned udp_sum(const ref bytes_t data, input frame_c frame);
    int unsigned sum = 0;
    int udp_length = get16(data, frame.udp_pos + 4);
    if (frame.encap == ENCAP_IPV4) begin
      sum = sum16(data, frame.ip_pos + 12, 8, sum);
    end else begin
      sum = sum16(data, frame.ip_pos + 8, 32, sum);
    end
    sum += 17 + udp_length;
    sum = sum16(data, frame.udp_pos, udp_length, sum);
    return fold16(sum);
  endfunction

  function automatic longint unsigned pick_correction();
    case ($urandom_range(0, 6))
      0: return {$urandom(), $urandom()};
      1: return {48'hFFFF_FFFF_FFFF, 16'($urandom())};
      2: return -longint'($urandom_range(1, 1 << 20));
      3: return {48'h7FFF_FFFF_FFFF, 16'($urandom())};
      4: return 64'h8000_0000_0000_0000;
      5: return 64'd0;
      default: return {32'hFFFF_FFFF, $urandom()};
    endcase
  endfunction

  // Ones' complement sum of the old words and the complements of the new ones, as sixteen bits
  // and a carry of up to three. Frames whose two carries meet exercise the second fold.
  function automatic bit folds_twice(input longint unsigned old_value,
                                     input longint unsigned new_value);
    int unsigned total = 0;
    for (int word = 0; word < 4; word++) begin
      total += int'(16'(old_value >> (16 * word)));
      total += int'(16'(~(new_value >> (16 * word))));
    end
    return (total & 32'hFFFF) + (total >> 16) > 32'hFFFF;
  endfunction

  // a cut frame ends before the end of its correction field, and the directed one is an
  // untagged IPv4 Sync with 16 octets of options cut at 60 octets, PTP octet 0 at 58
  function automatic frame_c make_frame(input bit fold, input bit cut = 0,
                                        input bit directed = 0);
    frame_c frame = new;
    logic [47:0] ingress;
    longint unsigned correction;
    bytes_t data;
    int pos;
    int ptp_pos;
    int message_length;
    int message_type;
    bit two_step;
    bit event_port;
    bit trailer;
    int udp_extra;
    int udp_length;
    int shim;
    edit_t edit;

    for (int octet = 0; octet < 12; octet++) data.push_back(8'($urandom()));
    frame.tags = directed ? 0 : $urandom_range(0, 2);
    for (int tag = 0; tag < frame.tags; tag++) begin
      int tpid = (frame.tags == 2 && tag == 0) ? 32'h88A8 : 32'h8100;
      data.push_back(8'(tpid >> 8));
      data.push_back(8'(tpid));
      data.push_back(8'($urandom()));
      data.push_back(8'($urandom()));
    end
    frame.rtag = !directed && $urandom_range(0, 3) == 0;
    if (frame.rtag) begin
      data.push_back(8'hF1);
      data.push_back(8'hC1);
      repeat (4) data.push_back(8'($urandom()));
    end

    edit = '0;
    edit.no_edit = $urandom_range(0, 11) == 0;
    frame.encap = encap_e'($urandom_range(0, 9) == 0 ? ENCAP_NONE : $urandom_range(1, 3));

    message_type = $urandom_range(0, 5) == 0 ? 8 + $urandom_range(0, 5) : $urandom_range(0, 3);
    two_step = $urandom_range(0, 7) == 0;
    event_port = $urandom_range(0, 9) != 0;
    if (fold) begin
      edit.no_edit = 0;
      frame.encap = encap_e'($urandom_range(2, 3));
      message_type = $urandom_range(0, 3);
      two_step = 0;
      event_port = 1;
    end
    if (cut || directed) begin
      edit.no_edit = 0;
      frame.encap = encap_e'($urandom_range(1, 3));
      message_type = $urandom_range(0, 3);
      two_step = 0;
      event_port = 1;
    end
    if (directed) begin
      frame.encap = ENCAP_IPV4;
      message_type = 0;
    end
    case ($urandom_range(0, 5))
      0: message_length = 54;
      1: message_length = 44 + 2 * $urandom_range(0, 40);
      2: message_length = 45 + 2 * $urandom_range(0, 8);
      default: message_length = 44;
    endcase
    if (directed) message_length = 44;
    trailer = !directed && (fold || $urandom_range(0, 2) != 0);
    udp_extra = trailer ? 2 : ($urandom_range(0, 1) == 0 ? 0 : 4);
    udp_length = 8 + message_length + udp_extra;

    // Every real header has an even length. An odd shim after the ethertype puts the fields at
    // odd offsets, which the stage must handle as well, so every lane of every field is met.
    shim = !directed && $urandom_range(0, 3) == 0 ? 2 * $urandom_range(0, 3) + 1 : 0;

    case (frame.encap)
      ENCAP_NONE: begin
        data.push_back(8'h12);
        data.push_back(8'h34);
        ptp_pos = data.size();
      end
      ENCAP_ETHERNET: begin
        data.push_back(8'h88);
        data.push_back(8'hF7);
        repeat (shim) data.push_back(8'($urandom()));
        ptp_pos = data.size();
      end
      ENCAP_IPV4: begin
        int ihl = directed ? 9 : $urandom_range(5, 7);
        data.push_back(8'h08);
        data.push_back(8'h00);
        repeat (shim) data.push_back(8'($urandom()));
        frame.ip_pos = data.size();
        data.push_back(8'(8'h40 | ihl));
        data.push_back(8'h00);
        data.push_back(8'((4 * ihl + udp_length) >> 8));
        data.push_back(8'(4 * ihl + udp_length));
        repeat (4) data.push_back(8'($urandom()));
        data.push_back(8'd64);
        data.push_back(8'd17);
        repeat (2) data.push_back(8'($urandom()));
        repeat (8 + 4 * (ihl - 5)) data.push_back(8'($urandom()));
        frame.udp_pos = data.size();
      end
      default: begin
        bit hop = $urandom_range(0, 3) == 0;
        data.push_back(8'h86);
        data.push_back(8'hDD);
        repeat (shim) data.push_back(8'($urandom()));
        frame.ip_pos = data.size();
        data.push_back(8'h60);
        repeat (3) data.push_back(8'($urandom()));
        data.push_back(8'((udp_length + (hop ? 8 : 0)) >> 8));
        data.push_back(8'(udp_length + (hop ? 8 : 0)));
        data.push_back(hop ? 8'd0 : 8'd17);
        data.push_back(8'd64);
        repeat (32) data.push_back(8'($urandom()));
        if (hop) begin
          data.push_back(8'd17);
          data.push_back(8'd0);
          data.push_back(8'd1);
          data.push_back(8'd4);
          repeat (4) data.push_back(8'd0);
        end
        frame.udp_pos = data.size();
      end
    endcase

    if (frame.encap == ENCAP_IPV4 || frame.encap == ENCAP_IPV6) begin
      repeat (2) data.push_back(8'($urandom()));
      data.push_back(8'(event_port ? 16'd319 >> 8 : 16'd320 >> 8));
      data.push_back(8'(event_port ? 16'd319 : 16'd320));
      data.push_back(8'(udp_length >> 8));
      data.push_back(8'(udp_length));
      data.push_back(8'h00);
      data.push_back(8'h00);
      ptp_pos = data.size();
    end

    // PTP message, random body
    repeat (message_length) data.push_back(8'($urandom()));
    data[ptp_pos] = 8'({4'($urandom()), 4'(message_type)});
    data[ptp_pos+1] = 8'h02;
    put16(data, ptp_pos + 2, message_length);
    data[ptp_pos+6] = {data[ptp_pos+6][7:2], two_step, data[ptp_pos+6][0]};
    // a correction whose update needs the second fold, for the fixed elapsed count
    ingress = {$urandom(), 16'($urandom())};
    correction = pick_correction();
    // the sum depends on the residence modulo 0xFFFF, so the ingress count is drawn again too
    while (fold && !folds_twice(correction, correction + longint'(48'(FOLD_ELAPSED - ingress)))) begin
      correction = {$urandom(), $urandom()};
      ingress = {$urandom(), 16'($urandom())};
    end
    put64(data, ptp_pos + 8, correction);

    if (frame.encap == ENCAP_IPV4 || frame.encap == ENCAP_IPV6) begin
      for (int octet = 0; octet < udp_extra; octet++) begin
        case ($urandom_range(0, 4))
          0: data.push_back(8'h00);
          1: data.push_back(8'hFF);
          default: data.push_back(8'($urandom()));
        endcase
      end
      if (frame.encap == ENCAP_IPV6 || directed || $urandom_range(0, 4) != 0) begin
        int unsigned sum = udp_sum(data, frame);
        int checksum = int'(16'(~sum));
        put16(data, frame.udp_pos + 6, checksum == 0 ? 32'hFFFF : checksum);
      end
    end
    while (data.size() < MIN_FRAME || $urandom_range(0, 9) == 0) data.push_back(8'($urandom()));
    if (directed) begin
      data = data[0:MIN_FRAME-1];
    end else if (cut) begin
      int length = ptp_pos + $urandom_range(0, 15);
      if (length < MIN_FRAME) length = MIN_FRAME;
      if (length < data.size()) data = data[0:length-1];
    end

    edit.ptp_event = frame.encap != ENCAP_NONE && message_type < 4 && !two_step
        && (frame.encap == ENCAP_ETHERNET || event_port);
    edit.ptp_udp = frame.encap == ENCAP_IPV4 || frame.encap == ENCAP_IPV6;
    edit.ptp_ipv6 = frame.encap == ENCAP_IPV6;
    edit.ptp_offset = LEN_W'(ptp_pos);
    edit.ptp_trailer = edit.ptp_udp && trailer;
    edit.ts_tag = 8'($urandom());

    frame.data = data;
    frame.meta = '0;
    frame.meta.length = LEN_W'(data.size());
    frame.meta.ingress_elapsed = ingress;
    frame.meta.edit = edit;
    return frame;
  endfunction

  // reference: the frame as the transparent clock section of the interface reference sends it
  function automatic bytes_t reference(input frame_c frame, input logic [47:0] egress,
                                       input logic [31:0] offset, output bit counted);
    bytes_t data = frame.data;
    edit_t edit = frame.meta.edit;
    int ptp_pos = int'(edit.ptp_offset);
    logic [47:0] residence;
    longint unsigned old_value;
    longint unsigned new_value;

    counted = 0;
    if (!edit.ptp_event || edit.no_edit || ptp_pos + 16 > data.size()) return data;
    if (edit.ptp_ipv6 && !edit.ptp_trailer) begin
      counted = 1;
      return data;
    end

    residence = egress + {offset, 16'd0} - frame.meta.ingress_elapsed;
    old_value = get64(data, ptp_pos + 8);
    new_value = old_value + longint'(residence);
    put64(data, ptp_pos + 8, new_value);

    if (edit.ptp_udp && !edit.ptp_ipv6 && !edit.ptp_trailer) begin
      put16(data, ptp_pos - 2, 0);
    end
    if (edit.ptp_udp && edit.ptp_trailer) begin
      int message_length = get16(data, ptp_pos + 2);
      int place = ptp_pos + message_length;
      if (message_length >= 44 && place + 2 <= data.size()) begin
        longint trailer;
        longint value;
        trailer = message_length % 2 == 1 ? longint'({data[place+1], data[place]})
            : longint'({data[place], data[place+1]});
        value = trailer;
        for (int word = 0; word < 4; word++) begin
          value += longint'(16'(old_value >> (16 * word)));
          value -= longint'(16'(new_value >> (16 * word)));
        end
        value = value % 65535;
        if (value < 0) value += 65535;
        if (value == 0) value = 65535;
        if (message_length % 2 == 1) begin
          data[place] = 8'(value);
          data[place+1] = 8'(value >> 8);
        end else begin
          put16(data, place, int'(value));
        end
      end
    end
    return data;
  endfunction

  function automatic void note_cases(input frame_c frame, input bytes_t sent, input bit lane4,
                                     input bit line);
    edit_t edit = frame.meta.edit;
    int ptp_pos = int'(edit.ptp_offset);
    if (line) seen_lane[lane4]++;
    if (frame.encap == ENCAP_NONE) return;
    seen_type[frame.data[ptp_pos][3:0]]++;
    seen_encap[frame.encap]++;
    seen_tags[frame.tags]++;
    if (frame.data[ptp_pos+6][1]) seen_two_step++;
    if (edit.no_edit) seen_directed++;
    if (!edit.ptp_event || edit.no_edit) return;
    if (ptp_pos + 16 > frame.data.size()) begin
      seen_cut[frame.encap]++;
      if (frame.encap == ENCAP_IPV4 && !edit.ptp_trailer && ptp_pos - 2 < frame.data.size()
          && get16(frame.data, ptp_pos - 2) != 0) begin
        seen_cut_checksum++;
      end
      return;
    end
    if (edit.ptp_udp && edit.ptp_trailer && frame.data[ptp_pos+3][0]) seen_odd_length++;
    if (ptp_pos % 8 == 1) seen_odd_place++;
    if (frame.encap == ENCAP_IPV4) begin
      if (!edit.ptp_trailer) seen_ipv4_bare++;
      else if (get16(frame.data, frame.udp_pos + 6) == 0) seen_ipv4_zero_sum++;
      else seen_ipv4_trailer++;
    end
    if (frame.encap == ENCAP_IPV6) begin
      if (edit.ptp_trailer) seen_ipv6_trailer++;
      else seen_ipv6_bare++;
    end
    if (!(frame.encap == ENCAP_IPV6 && !edit.ptp_trailer)) begin
      longint unsigned old_value = get64(frame.data, ptp_pos + 8);
      longint unsigned new_value = get64(sent, ptp_pos + 8);
      if (old_value[63:48] == 16'hFFFF && new_value[63:48] != 16'hFFFF) seen_long_carry++;
      if (old_value[63]) seen_negative++;
      if (new_value < old_value) seen_wrap++;
      if (edit.ptp_trailer && folds_twice(old_value, new_value)) seen_second_fold++;
    end
  endfunction

  // independent check of every UDP datagram sent
  function automatic void check_udp(input frame_c frame, input bytes_t sent, input int index);
    if (frame.encap != ENCAP_IPV4 && frame.encap != ENCAP_IPV6) return;
    if (frame.udp_pos + get16(frame.data, frame.udp_pos + 4) > frame.data.size()) return;
    if (frame.encap == ENCAP_IPV4 && get16(sent, frame.udp_pos + 6) == 0) return;
    if (udp_sum(sent, frame) != 32'hFFFF) begin
      $display("frame %0d: UDP checksum of the datagram sent fails (sum %04x)", index,
               udp_sum(sent, frame));
      errors++;
    end
  endfunction

  function automatic void compare(input frame_c frame, input bytes_t got, input bytes_t want,
                                  input int index, input string where);
    if (got.size() != want.size()) begin
      $display("%s frame %0d: %0d bytes, want %0d", where, index, got.size(), want.size());
      errors++;
      return;
    end
    for (int octet = 0; octet < want.size(); octet++) begin
      if (got[octet] != want[octet]) begin
        $display("%s frame %0d octet %0d: %02x, want %02x (ptp at %0d, encap %0d)", where, index,
                 octet, got[octet], want[octet], frame.meta.edit.ptp_offset, frame.encap);
        errors++;
        return;
      end
    end
  endfunction

  // sources, one beat a cycle from the sop on, random gaps between frames
  int  src_frame [PATHS];
  int  src_beat  [PATHS];
  int  src_gap   [PATHS];
  bit  src_permit[PATHS];
  bit  src_stall [PATHS];

  for (genvar path = 0; path < PATHS; path++) begin : g_source
    always_comb begin
      frame_c frame;
      int first;
      frame = null;
      first = 0;
      in_stream[path].valid = 1'b0;
      in_stream[path].data = '0;
      in_stream[path].keep = '0;
      in_stream[path].sop = 1'b0;
      in_stream[path].eop = 1'b0;
      in_stream[path].err = 1'b0;
      in_stream[path].meta = '0;
      in_stream[path].start_ok = 1'b0;
      if (rst_n && src_frame[path] < FRAMES && (src_beat[path] != 0 || src_gap[path] == 0)
          && !src_stall[path]) begin
        frame = frames[src_frame[path]];
        first = 8 * src_beat[path];
        in_stream[path].valid = 1'b1;
        in_stream[path].sop = src_beat[path] == 0;
        in_stream[path].eop = first + 8 >= frame.data.size();
        for (int lane = 0; lane < 8; lane++) begin
          if (first + lane < frame.data.size()) begin
            in_stream[path].data[8*lane+:8] = frame.data[first+lane];
            in_stream[path].keep[lane] = 1'b1;
          end
        end
        in_stream[path].meta = frame.meta;
        in_stream[path].start_ok = src_permit[path];
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        src_frame[path] <= 0;
        src_beat[path] <= 0;
        src_gap[path] <= 0;
        src_permit[path] <= 1'b1;
        src_stall[path] <= 1'b0;
      end else begin
        src_permit[path] <= $urandom_range(0, 3) != 0;
        // Only the stage path's source pauses inside a frame, after a beat is taken, since the MAC
        // would underrun. A beat once offered stays offered.
        src_stall[path] <= path == PATH_STAGE && in_stream[path].valid && in_stream[path].ready
            && !in_stream[path].eop && $urandom_range(0, 2) == 0;
        if (in_stream[path].valid && in_stream[path].ready) begin
          if (in_stream[path].eop) begin
            src_frame[path] <= src_frame[path] + 1;
            src_beat[path] <= 0;
            src_gap[path] <= $urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, 6);
          end else begin
            src_beat[path] <= src_beat[path] + 1;
          end
        end else if (src_beat[path] == 0 && src_gap[path] != 0) begin
          src_gap[path] <= src_gap[path] - 1;
        end
      end
    end
  end

  // stage path: a model MAC that starts when allowed and pauses at random inside a frame
  bit       stage_in_frame;
  bit       stage_permit;
  bit       stage_pause;
  int       stage_frame;
  bytes_t   stage_got;
  logic [47:0] stage_egress;
  logic [31:0] stage_offset;
  bit       stage_counted_due;
  bit       stage_counted_want;
  longint   stage_last_end;

  assign stage_start = !stage_in_frame && stage_permit && out_stream[PATH_STAGE].valid
      && out_stream[PATH_STAGE].sop && out_stream[PATH_STAGE].start_ok;
  assign out_stream[PATH_STAGE].ready = stage_in_frame && !stage_pause;

  always @(posedge clk) begin
    stage_elapsed <= {$urandom(), 16'($urandom())};
    if (stage_frame + 1 >= FRAMES - FOLD_FRAMES) stage_elapsed <= FOLD_ELAPSED;
    case ($urandom_range(0, 4))
      0: stage_offset_now <= 32'h8000_0000;
      1: stage_offset_now <= 32'h7FFF_FFFF;
      2: stage_offset_now <= 32'($signed($urandom_range(0, 2000)) - 1000);
      default: stage_offset_now <= $urandom();
    endcase
    if (stage_frame + 1 >= FRAMES - FOLD_FRAMES) stage_offset_now <= '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_in_frame <= 0;
      stage_permit <= 0;
      stage_pause <= 0;
      stage_frame <= 0;
      stage_counted_due <= 0;
      stage_last_end <= 0;
    end else begin
      stage_permit <= $urandom_range(0, 2) != 0;
      stage_pause <= stage_in_frame && $urandom_range(0, 4) == 0;
      stage_counted_due <= 0;
      if (stage_counted_due && stage_no_update != stage_counted_want) begin
        $display("stage frame %0d: no_update %0b, want %0b", stage_frame,
                 stage_no_update, stage_counted_want);
        errors++;
      end
      if (!stage_counted_due && stage_no_update) begin
        $display("stage: no_update outside a start");
        errors++;
      end
      if (stage_start) begin
        bit counted;
        bytes_t want;
        stage_in_frame <= 1;
        stage_egress <= stage_elapsed;
        stage_offset <= stage_offset_now;
        want = reference(frames[stage_frame], stage_elapsed,
                         stage_offset_now, counted);
        stage_counted_due <= 1;
        stage_counted_want <= counted;
        stage_got.delete();
        if (cycle == stage_last_end + 1) seen_back_to_back++;
      end
      if (stage_in_frame && out_stream[PATH_STAGE].ready) begin
        if (out_stream[PATH_STAGE].valid) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (out_stream[PATH_STAGE].keep[lane]) begin
              stage_got.push_back(out_stream[PATH_STAGE].data[8*lane+:8]);
            end
          end
          if (out_stream[PATH_STAGE].eop) begin
            bit counted;
            bytes_t want;
            want = reference(frames[stage_frame], stage_egress, stage_offset, counted);
            compare(frames[stage_frame], stage_got, want, stage_frame, "stage");
            check_udp(frames[stage_frame], stage_got, stage_frame);
            note_cases(frames[stage_frame], stage_got, 0, 0);
            stage_in_frame <= 0;
            stage_frame <= stage_frame + 1;
            stage_last_end <= cycle;
          end
        end
      end
    end
  end

  // line path: the elapsed count runs at a fixed random rate from near its wrap
  logic [47:0] line_base;
  logic [47:0] line_step;

  function automatic logic [47:0] elapsed_at(input longint at_cycle);
    return line_base + 48'(at_cycle) * line_step;
  endfunction

  assign line_elapsed = elapsed_at(cycle + longint'(ELAPSED_LEAD));

  logic [31:0] line_offsets[$];
  bit          line_in_frame;
  bytes_t      line_got;
  int          line_frame;
  logic [47:0] line_egress;
  bit          line_lane4;

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_hold <= 1'b0;
      line_offset_now <= '0;
    end else begin
      mac_hold <= $urandom_range(0, 3) == 0;
      line_offset_now <= $urandom_range(0, 7) == 0 ? $urandom() : line_offset_now;
      if (line_start) line_offsets.push_back(line_offset_now);
    end
  end

  int line_counted_want;
  int line_counted;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_in_frame = 0;
      line_frame = 0;
      line_counted = 0;
    end else begin
      if (line_no_update) line_counted++;
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] octet;
        logic control;
        octet = line_txd[8*lane+:8];
        control = line_txc[lane];
        if (control && octet == CHAR_START && (lane == 0 || lane == 4)) begin
          line_in_frame = 1;
          line_got.delete();
          line_egress = elapsed_at(cycle);
          line_lane4 = lane == 4;
        end else if (line_in_frame && control) begin
          line_in_frame = 0;
          check_line_frame();
        end else if (line_in_frame) begin
          line_got.push_back(octet);
        end
      end
    end
  end

  task automatic check_line_frame();
    bytes_t want;
    bytes_t body;
    bit counted;
    int unsigned crc;
    logic [31:0] fcs;
    logic [31:0] offset;
    frame_c frame;

    if (line_frame >= FRAMES || line_offsets.size() == 0) begin
      $display("line: frame %0d not expected", line_frame);
      errors++;
      return;
    end
    frame = frames[line_frame];
    offset = line_offsets.pop_front();
    want = reference(frame, line_egress, offset, counted);
    if (counted) line_counted_want++;
    if (line_got.size() < 11) begin
      $display("line frame %0d: %0d octets", line_frame, line_got.size());
      errors++;
      line_frame++;
      return;
    end
    for (int octet = 0; octet < 6; octet++) begin
      if (line_got[octet] != 8'h55) begin
        $display("line frame %0d: preamble octet %0d is %02x", line_frame, octet, line_got[octet]);
        errors++;
      end
    end
    if (line_got[6] != SFD) begin
      $display("line frame %0d: SFD %02x", line_frame, line_got[6]);
      errors++;
    end
    body = line_got[7:line_got.size()-5];
    crc = 0;
    foreach (body[octet]) crc = tb_crc32_byte(crc, body[octet]);
    fcs = {line_got[line_got.size()-1], line_got[line_got.size()-2], line_got[line_got.size()-3],
           line_got[line_got.size()-4]};
    if (fcs != crc) begin
      $display("line frame %0d: FCS %08x, CRC-32 of the frame %08x", line_frame, fcs, crc);
      errors++;
    end
    compare(frame, body, want, line_frame, "line");
    check_udp(frame, body, line_frame);
    note_cases(frame, body, line_lane4, 1);
    line_frame++;
  endtask

  function automatic void require(input bit met, input string what);
    if (!met) begin
      $display("case not met: %s", what);
      errors++;
    end
  endfunction

  initial begin
    errors = 0;
    for (int index = 0; index < FRAMES; index++) begin
      frames[index] = make_frame(index >= FRAMES - FOLD_FRAMES,
                                 index < FRAMES - FOLD_FRAMES && $urandom_range(0, 9) == 0,
                                 index == 1);
    end
    line_base = 48'hFFFF_FFFF_FFFF - 48'($urandom_range(0, 1 << 24));
    line_step = 48'h2_8F5C + 48'($urandom_range(0, 255));
    line_counted_want = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    wait (stage_frame == FRAMES && line_frame == FRAMES);
    repeat (8) @(posedge clk);

    if (line_counted != line_counted_want) begin
      $display("line: TC_NO_UPDATE events %0d, want %0d", line_counted, line_counted_want);
      errors++;
    end
    for (int message_type = 0; message_type < 4; message_type++) begin
      require(seen_type[message_type] > 0, $sformatf("message type %0d", message_type));
    end
    for (int encap = 1; encap < 4; encap++) require(seen_encap[encap] > 0, "encapsulation");
    for (int tags = 0; tags < 3; tags++) require(seen_tags[tags] > 0, "tag count");
    require(seen_lane[0] > 0 && seen_lane[1] > 0, "both start lanes");
    require(seen_ipv4_trailer > 0, "IPv4 with trailer");
    require(seen_ipv4_zero_sum > 0, "IPv4 with trailer and zero checksum");
    require(seen_ipv4_bare > 0, "IPv4 without trailer");
    require(seen_ipv6_trailer > 0, "IPv6 with trailer");
    require(seen_ipv6_bare > 0, "IPv6 without trailer");
    require(seen_odd_length > 0, "odd message length");
    require(seen_two_step > 0, "two-step message");
    require(seen_directed > 0, "directed host frame");
    require(seen_long_carry > 0, "carry through all 64 bits");
    require(seen_negative > 0, "negative correction");
    require(seen_wrap > 0, "correction wrap");
    require(seen_back_to_back > 0, "back-to-back starts");
    require(seen_odd_place > 0, "PTP message at an odd offset");
    require(seen_second_fold > 0, "trailer sum folded twice");
    require(seen_cut[ENCAP_IPV4] > 0, "IPv4 cut before the end of its correction field");
    require(seen_cut[ENCAP_IPV6] > 0, "IPv6 cut before the end of its correction field");
    require(seen_cut_checksum > 0, "cut IPv4 without trailer and with a checksum");
    $display("frames %0d a path; lane 0 and 4 starts %0d and %0d", FRAMES, seen_lane[0],
             seen_lane[1]);
    $display("IPv4 trailer %0d, zero checksum %0d, no trailer %0d; IPv6 trailer %0d, no trailer %0d",
             seen_ipv4_trailer, seen_ipv4_zero_sum, seen_ipv4_bare, seen_ipv6_trailer,
             seen_ipv6_bare);
    $display("odd length %0d, full carries %0d, negative %0d, wraps %0d, back to back %0d",
             seen_odd_length, seen_long_carry, seen_negative, seen_wrap, seen_back_to_back);
    $display("trailer sums folded twice %0d", seen_second_fold);
    $display("cut before the end of the correction field: IPv4 %0d, IPv6 %0d, checksum kept %0d",
             seen_cut[ENCAP_IPV4], seen_cut[ENCAP_IPV6], seen_cut_checksum);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
