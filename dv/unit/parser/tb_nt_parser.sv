module tb_nt_parser;
  import nt_pkg::*;

  localparam int MAX_FRAMES = 4096;
  localparam int MAX_BYTES = 512;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NUM_MODES = 3;
  localparam int MAX_REPORTS = 20;

  // field groups of the frame file
  localparam int CARE_L2_ADDR = 0;
  localparam int CARE_TAGS = 1;
  localparam int CARE_ETHERTYPE = 2;
  localparam int CARE_IP = 3;
  localparam int CARE_UDP = 4;
  localparam int CARE_PTP = 5;
  localparam int CARE_FLAGS = 6;

  typedef enum int {
    MODE_BACK_TO_BACK,
    MODE_GAPS,
    MODE_GAPS_RESET
  } mode_e;

  logic          clk;
  logic          rst_n;
  logic          valid;
  logic          sop;
  logic          eop;
  logic   [63:0] data;
  logic   [ 7:0] keep;
  logic          result_valid;
  parse_t        result;

  nt_ingress_capture_bind binds ();

  nt_parser dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (valid),
      .sop         (sop),
      .eop         (eop),
      .data        (data),
      .keep        (keep),
      .result_valid(result_valid),
      .result      (result)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // frames and expectations
  string        frame_name  [MAX_FRAMES];
  int           frame_length[MAX_FRAMES];
  logic   [7:0] frame_bytes [MAX_FRAMES] [MAX_BYTES];
  parse_t       frame_expect[MAX_FRAMES];
  logic   [7:0] frame_care  [MAX_FRAMES];
  int           frame_place [MAX_FRAMES];
  int           num_frames;

  task automatic load_frames(input string path);
    int fd;
    int code;
    string line;
    logic [127:0] value[30];
    logic [7:0] care;
    logic [7:0] byte_value;
    string name;
    int length;
    parse_t expect_fields;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    num_frames = 0;
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code == 0 || line.len() < 2 || line[0] == "#") begin
        continue;
      end
      code = $sscanf(
          line,
          "%s %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          name,
          length,
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          value[10],
          value[11],
          value[12],
          value[13],
          value[14],
          value[15],
          value[16],
          value[17],
          value[18],
          value[19],
          value[20],
          value[21],
          value[22],
          value[23],
          value[24],
          value[25],
          value[26],
          value[27],
          value[28],
          value[29],
          care
      );
      if (code != 33) begin
        $fatal(1, "unparsed expectation line (%0d items): %s", code, line);
      end
      if (length < 1 || length > MAX_BYTES || num_frames == MAX_FRAMES) begin
        $fatal(1, "frame %s: length %0d or count out of range", name, length);
      end
      for (int i = 0; i < length; i++) begin
        code = $fscanf(fd, "%h", byte_value);
        if (code != 1) begin
          $fatal(1, "frame %s: byte %0d unreadable", name, i);
        end
        frame_bytes[num_frames][i] = byte_value;
      end
      code = $fgets(line, fd);

      expect_fields = '0;
      expect_fields.da = value[0][47:0];
      expect_fields.sa = value[1][47:0];
      expect_fields.tag_count = value[2][1:0];
      expect_fields.stag = value[3][0];
      expect_fields.ctag = value[4][0];
      expect_fields.pcp = value[5][2:0];
      expect_fields.dei = value[6][0];
      expect_fields.vid = value[7][11:0];
      expect_fields.inner_vid = value[8][11:0];
      expect_fields.ethertype = value[9][15:0];
      expect_fields.rtag = value[10][0];
      expect_fields.rtag_seq = value[11][15:0];
      expect_fields.ipv4 = value[12][0];
      expect_fields.ipv6 = value[13][0];
      expect_fields.ip_src = value[14];
      expect_fields.ip_dst = value[15];
      expect_fields.dscp = value[16][5:0];
      expect_fields.ip_proto = value[17][7:0];
      expect_fields.udp = value[18][0];
      expect_fields.l4_sport = value[19][15:0];
      expect_fields.l4_dport = value[20][15:0];
      expect_fields.ecpri = value[21][0];
      expect_fields.ptp = value[22][0];
      expect_fields.ptp_udp = value[23][0];
      expect_fields.ptp_msg_type = value[24][3:0];
      expect_fields.ptp_two_step = value[25][0];
      expect_fields.ptp_offset = value[26][LEN_W-1:0];
      expect_fields.ptp_trailer = value[27][0];
      expect_fields.link_local = value[28][0];
      expect_fields.truncated = value[29][0];

      frame_name[num_frames] = name;
      frame_length[num_frames] = length;
      frame_expect[num_frames] = expect_fields;
      frame_care[num_frames] = care;
      num_frames++;
    end
    $fclose(fd);
    if (num_frames == 0) begin
      $fatal(1, "no frames in %s", path);
    end
  endtask

  // Copies of every whole PTP frame cut inside the first 16 octets of the message. Each is
  // truncated, and ptp_offset must still give PTP octet 0.
  task automatic add_cut_frames();
    int loaded;
    int cuts[4] = '{0, 7, 8, 15};
    loaded = num_frames;
    for (int index = 0; index < MAX_FRAMES; index++) frame_place[index] = -1;
    for (int index = 0; index < loaded; index++) begin
      parse_t want;
      want = frame_expect[index];
      if (want.ptp && !want.truncated) begin
        foreach (cuts[k]) begin
          if (num_frames == MAX_FRAMES) $fatal(1, "no room for the cut frames");
          frame_name[num_frames] = $sformatf("%s_cut%0d", frame_name[index], cuts[k]);
          frame_length[num_frames] = int'(want.ptp_offset) + cuts[k];
          frame_bytes[num_frames] = frame_bytes[index];
          frame_expect[num_frames] = want;
          frame_expect[num_frames].truncated = 1'b1;
          frame_care[num_frames] = frame_care[index] & ~(8'd1 << CARE_PTP);
          frame_place[num_frames] = int'(want.ptp_offset);
          num_frames++;
        end
      end
    end
  endtask

  // comparison
  int unsigned num_errors;
  int unsigned num_checked;

  task automatic mismatch(input int index, input string field, input logic [127:0] got,
                          input logic [127:0] want);
    num_errors++;
    if (num_errors <= MAX_REPORTS) begin
      $display("frame %0d %s: %s is %0h, expected %0h", index, frame_name[index], field, got, want);
    end
  endtask

  `define CHECK_FIELD(field) \
    if (got.field != want.field) mismatch(index, `"field`", 128'(got.field), 128'(want.field));

  task automatic compare(input int index, input parse_t got);
    parse_t want;
    logic [7:0] care;

    want = frame_expect[index];
    care = frame_care[index];
    num_checked++;
    `CHECK_FIELD(truncated)
    if (care[CARE_L2_ADDR]) begin
      `CHECK_FIELD(da)
      `CHECK_FIELD(sa)
      `CHECK_FIELD(link_local)
    end
    if (care[CARE_TAGS]) begin
      `CHECK_FIELD(tag_count)
      `CHECK_FIELD(stag)
      `CHECK_FIELD(ctag)
      if (want.tag_count != 0) begin
        `CHECK_FIELD(pcp)
        `CHECK_FIELD(dei)
        `CHECK_FIELD(vid)
      end
      if (want.tag_count == 2) begin
        `CHECK_FIELD(inner_vid)
      end
    end
    if (care[CARE_ETHERTYPE]) begin
      `CHECK_FIELD(rtag)
      `CHECK_FIELD(ethertype)
      if (want.rtag) begin
        `CHECK_FIELD(rtag_seq)
      end
    end
    if (care[CARE_IP]) begin
      `CHECK_FIELD(ipv4)
      `CHECK_FIELD(ipv6)
      if (want.ipv4 || want.ipv6) begin
        `CHECK_FIELD(ip_src)
        `CHECK_FIELD(ip_dst)
        `CHECK_FIELD(dscp)
        `CHECK_FIELD(ip_proto)
      end
    end
    if (care[CARE_UDP]) begin
      `CHECK_FIELD(udp)
      if (want.udp) begin
        `CHECK_FIELD(l4_sport)
        `CHECK_FIELD(l4_dport)
      end
    end
    if (care[CARE_FLAGS]) begin
      `CHECK_FIELD(ecpri)
      `CHECK_FIELD(ptp)
      `CHECK_FIELD(ptp_udp)
    end
    if (frame_place[index] >= 0 && got.ptp_offset != LEN_W'(frame_place[index])) begin
      mismatch(index, "ptp_offset", 128'(got.ptp_offset), 128'(frame_place[index]));
    end
    if (care[CARE_PTP] && want.ptp) begin
      `CHECK_FIELD(ptp_msg_type)
      `CHECK_FIELD(ptp_two_step)
      `CHECK_FIELD(ptp_offset)
      `CHECK_FIELD(ptp_trailer)
    end
  endtask

  `undef CHECK_FIELD

  // result monitor: one result exactly one cycle after each eop beat
  int   expected_queue [$];
  logic eop_last_cycle;

  always @(negedge clk) begin
    if (!rst_n) begin
      eop_last_cycle <= 1'b0;
      expected_queue.delete();
    end else begin
      if (result_valid != eop_last_cycle) begin
        num_errors++;
        $display("cycle %0d: result_valid %0b one cycle after eop %0b", cycle, result_valid,
                 eop_last_cycle);
      end
      if (result_valid) begin
        if (expected_queue.size() == 0) begin
          num_errors++;
          $display("cycle %0d: result with no frame outstanding", cycle);
        end else begin
          compare(expected_queue.pop_front(), result);
        end
      end
      eop_last_cycle <= valid && eop;
    end
  end

  // driver
  task automatic idle();
    valid <= 1'b0;
    sop   <= 1'b0;
    eop   <= 1'b0;
    data  <= 64'(longint'($urandom()) << 32 | longint'($urandom()));
    keep  <= 8'($urandom());
  endtask

  task automatic send_frame(input int index, input mode_e mode, input bit reset_inside);
    int num_beats;
    int reset_beat;
    logic [63:0] word;
    logic [7:0] word_keep;

    num_beats  = (frame_length[index] + WORD_BYTES - 1) / WORD_BYTES;
    reset_beat = (reset_inside && num_beats > 2) ? int'($urandom_range(num_beats - 2, 1)) : -1;
    for (int beat = 0; beat < num_beats; beat++) begin
      while (mode != MODE_BACK_TO_BACK && $urandom_range(
          99
      ) < 35) begin
        idle();
        @(posedge clk);
      end
      if (beat == reset_beat) begin
        idle();
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        idle();
        @(posedge clk);
        return;
      end
      word = '0;
      word_keep = '0;
      for (int lane = 0; lane < WORD_BYTES; lane++) begin
        if (beat * WORD_BYTES + lane < frame_length[index]) begin
          word[8*lane+:8] = frame_bytes[index][beat*WORD_BYTES+lane];
          word_keep[lane] = 1'b1;
        end else begin
          word[8*lane+:8] = 8'($urandom());
        end
      end
      valid <= 1'b1;
      sop   <= (beat == 0);
      eop   <= (beat == num_beats - 1);
      data  <= word;
      keep  <= (beat == num_beats - 1) ? word_keep : 8'hFF;
      if (beat == num_beats - 1) begin
        expected_queue.push_back(index);
      end
      @(posedge clk);
    end
    if (mode != MODE_BACK_TO_BACK) begin
      repeat ($urandom_range(
          3
      )) begin
        idle();
        @(posedge clk);
      end
    end
  endtask

  string frames_path;
  int unsigned num_resets;

  initial begin
    if (!$value$plusargs("frames=%s", frames_path)) begin
      frames_path = "dv/tests/cases/parser/parser_frames.txt";
    end
    load_frames(frames_path);
    add_cut_frames();

    rst_n = 1'b0;
    idle();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int mode = 0; mode < NUM_MODES; mode++) begin
      for (int index = 0; index < num_frames; index++) begin
        bit reset_inside;
        reset_inside = (mode == MODE_GAPS_RESET) && ($urandom_range(19) == 0);
        num_resets += int'(reset_inside);
        send_frame(index, mode_e'(mode), reset_inside);
      end
    end
    idle();
    repeat (4) @(posedge clk);

    if (expected_queue.size() != 0) begin
      $fatal(1, "%0d frames without a result", expected_queue.size());
    end
    if (num_errors != 0) begin
      $fatal(1, "tb_nt_parser: %0d mismatches in %0d results", num_errors, num_checked);
    end
    $display("tb_nt_parser: %0d frames in %0d modes, %0d results checked, %0d resets", num_frames,
             NUM_MODES, num_checked, num_resets);
    $finish;
  end

endmodule
