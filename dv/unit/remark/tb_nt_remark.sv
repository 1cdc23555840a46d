module tb_nt_remark;

  import nt_pkg::*;

  parameter int NUM_PORTS = 8;

  localparam int FRAMES = 400;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int WORD_INDEX_W = 9;
  localparam int FRAME_WORDS = 16;
  localparam int PORT = 1;

  logic clk;
  logic rst_n;
  remark_cfg_t [MAX_DEST-1:0] remark;
  logic frame_valid;
  edit_t frame_edit;
  logic [WORD_INDEX_W-1:0] word_index;
  logic [63:0] word_lo;
  logic [31:0] word_hi;
  logic in_frame;
  logic held;
  logic [FRAME_CELLS_W-1:0] cells_consumed;
  logic frame_done;
  logic tx_valid;
  logic [63:0] tx_data;
  logic [7:0] tx_keep;
  logic tx_sop;
  logic tx_eop;
  tx_meta_t tx_meta;
  logic [FRAME_WORDS-1:0][63:0] words;

  nt_reg_bus_if bus ();

  nt_egress_remark_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .clk   (clk),
      .rst_n (rst_n),
      .bus   (bus.device),
      .remark(remark)
  );

  nt_reg_bus_bind reg_bus_binds ();

  nt_egress_edit #(
      .DEST_PORT(PORT)
  ) u_edit (
      .clk            (clk),
      .rst_n          (rst_n),
      .remark         (remark[PORT]),
      .frame_valid    (frame_valid),
      .frame_length   (LEN_W'(FRAME_WORDS * 8)),
      .frame_src_port ('0),
      .frame_ts       ('0),
      .frame_elapsed  ('0),
      .frame_edit     (frame_edit),
      .start_ok       (1'b1),
      .withdraw       (1'b0),
      .word_index     (word_index),
      .word_lo        (word_lo),
      .word_hi        (word_hi),
      .word_lo_present(1'b1),
      .word_hi_present(1'b1),
      .in_frame       (in_frame),
      .held           (held),
      .cells_consumed (cells_consumed),
      .frame_done     (frame_done),
      .tx_valid       (tx_valid),
      .tx_ready       (1'b1),
      .tx_data        (tx_data),
      .tx_keep        (tx_keep),
      .tx_sop         (tx_sop),
      .tx_eop         (tx_eop),
      .tx_meta        (tx_meta)
  );

  assign word_lo = words[word_index[3:0]];
  assign word_hi = words[word_index[3:0]+1'b1][31:0];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // reference registers, from the remark register table
  logic [31:0] ref_ctrl[NUM_PORTS];
  logic [31:0] ref_green[NUM_PORTS];
  logic [31:0] ref_yellow[NUM_PORTS];
  int errors;
  int cycle;
  int beats;
  int frames_seen;
  logic [7:0] expect_tci_high;
  bit expect_tag;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  task automatic bus_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit expect_err);
    @(negedge clk);
    bus.wr_valid = 1'b1;
    bus.wr_addr = addr;
    bus.wr_data = data;
    bus.wr_strb = strb;
    @(negedge clk);
    bus.wr_valid = 1'b0;
    while (!bus.wr_ack) @(negedge clk);
    if (bus.wr_err !== expect_err) fail($sformatf("write %h: err %b", addr, bus.wr_err));
  endtask

  task automatic bus_read(logic [11:0] addr, logic [31:0] expected, bit expect_err);
    @(negedge clk);
    bus.rd_valid = 1'b1;
    bus.rd_addr = addr;
    @(negedge clk);
    bus.rd_valid = 1'b0;
    while (!bus.rd_ack) @(negedge clk);
    if (bus.rd_err !== expect_err || (!expect_err && bus.rd_data !== expected)) begin
      fail($sformatf("read %h: %h err %b, expected %h", addr, bus.rd_data, bus.rd_err, expected));
    end
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old_value[8*b+:8] = data[8*b+:8];
    return old_value;
  endfunction

  task automatic random_write();
    int p;
    int reg_index;
    logic [31:0] data;
    logic [3:0] strb;
    p = $urandom_range(0, NUM_PORTS - 1);
    reg_index = $urandom_range(0, 2);
    data = $urandom;
    strb = 4'($urandom);
    bus_write(12'(p * 256 + reg_index * 4), data, strb, 0);
    case (reg_index)
      0: ref_ctrl[p] = merge(ref_ctrl[p], data, strb) & 32'h3;
      1: ref_green[p] = merge(ref_green[p], data, strb);
      default: ref_yellow[p] = merge(ref_yellow[p], data, strb);
    endcase
  endtask

  // beat 1 of the edited frame carries bytes 8 to 15; a tag sent sits in bytes 12 to 15
  always @(posedge clk) begin
    if (tx_valid) begin
      if (tx_sop) beats = 0;
      else beats++;
      if (beats == 1 && expect_tag) begin
        if (tx_data[39:32] !== 8'h81 || tx_data[47:40] !== 8'h00 ||
            tx_data[55:48] !== expect_tci_high || tx_data[63:56] !== frame_edit.vid[7:0]) begin
          fail($sformatf("tag %h, expected 8100 %h%h", tx_data[63:32], expect_tci_high,
                         frame_edit.vid[7:0]));
        end
      end
    end
  end

  task automatic send_frame();
    edit_t e;
    bit green;
    bit enabled;
    logic [3:0] entry;
    logic [2:0] pcp;
    logic dei;
    for (int w = 0; w < FRAME_WORDS; w++) words[w] = {$urandom, $urandom};
    e = '0;
    e.tagged_in = 1'($urandom_range(0, 1));
    e.vid = 12'($urandom_range(1, 4094));
    e.pcp = 3'($urandom);
    e.dei = 1'($urandom);
    e.color = $urandom_range(0, 1) != 0 ? COLOR_YELLOW : COLOR_GREEN;
    e.untagged = $urandom_range(0, 3) == 0 ? port_mask_t'(1 << PORT) : '0;
    e.no_edit = $urandom_range(0, 9) == 0;
    green = e.color == COLOR_GREEN;
    enabled = green ? ref_ctrl[PORT][0] : ref_ctrl[PORT][1];
    entry = green ? ref_green[PORT][4*e.pcp+:4] : ref_yellow[PORT][4*e.pcp+:4];
    pcp = enabled ? entry[2:0] : e.pcp;
    dei = enabled ? entry[3] : e.dei;
    expect_tag = !e.no_edit && !e.untagged[PORT];
    expect_tci_high = {pcp, dei, e.vid[11:8]};
    @(negedge clk);
    frame_edit = e;
    frame_valid = 1'b1;
    while (!frame_done) @(negedge clk);
    frame_valid = 1'b0;
    frames_seen++;
    // a register write never lands inside the frame's first beats here
    repeat (3) @(negedge clk);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    frames_seen = 0;
    rst_n = 1'b0;
    frame_valid = 1'b0;
    frame_edit = '0;
    words = '0;
    expect_tag = 0;
    bus.wr_valid = 1'b0;
    bus.rd_valid = 1'b0;
    bus.wr_addr = '0;
    bus.wr_data = '0;
    bus.wr_strb = '0;
    bus.rd_addr = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ref_ctrl[p] = 32'h0;
      ref_green[p] = 32'h7654_3210;
      ref_yellow[p] = 32'hFEDC_BA98;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // reset values and the map
    for (int p = 0; p < 16; p++) begin
      for (int offset = 0; offset < 16; offset += 4) begin
        bit mapped;
        mapped = p < NUM_PORTS && offset <= 8;
        bus_read(12'(p * 256 + offset),
                 offset == 0 ? 32'h0 : offset == 4 ? 32'h7654_3210 : 32'hFEDC_BA98, !mapped);
      end
    end
    bus_write(12'(NUM_PORTS * 256), 32'h3, 4'hF, NUM_PORTS < 16);
    bus_write(12'h00C, 32'h3, 4'hF, 1);

    // frames with remarking off, then under random tables
    for (int i = 0; i < 20; i++) send_frame();
    for (int i = 0; i < FRAMES; i++) begin
      if ($urandom_range(0, 3) == 0) random_write();
      if ($urandom_range(0, 2) == 0) begin
        logic [31:0] value;
        value = 32'($urandom_range(0, 3));
        bus_write(12'(PORT * 256), value, 4'h1, 0);
        ref_ctrl[PORT] = merge(ref_ctrl[PORT], value, 4'h1) & 32'h3;
      end
      send_frame();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      bus_read(12'(p * 256), ref_ctrl[p], 0);
      bus_read(12'(p * 256 + 4), ref_green[p], 0);
      bus_read(12'(p * 256 + 8), ref_yellow[p], 0);
    end
    $display("%0d frames", frames_seen);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
