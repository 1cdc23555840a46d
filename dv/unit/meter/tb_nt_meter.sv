module tb_nt_meter;

  import nt_pkg::*;
  import nt_classify_pkg::*;
  import meter_model_pkg::*;

  parameter int METER_COUNT = 1024;
  parameter int RANDOM_CYCLES = 60_000;
  parameter int RATE_WINDOW = 400_000;
  parameter int IDLE_CYCLES = 1_200_000;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int CLEAR_LIMIT = 144;
  localparam int CMD_SPACING = 14;
  localparam int RING = 16;
  localparam int EARLY_CYCLE = 8;
  localparam int IN_CYCLE = 10;
  localparam int OUT_CYCLE = 12;
  localparam int RANDOM_METERS = 32;
  localparam int RATE_METERS = 8;
  localparam real CYCLES_PER_SECOND = 390.625e6;
  localparam real RATE_TOLERANCE = 0.005;
  localparam logic [11:0] METER_INFO = 12'h000;
  localparam logic [11:0] METER_READ_TIME = 12'h004;

  typedef enum int {
    SLOT_EMPTY,
    SLOT_FRAME,
    SLOT_CMD,
    SLOT_OTHER_CMD
  } slot_kind_e;

  typedef struct {
    slot_kind_e  kind;
    int          t;
    // frame
    bit          meter_valid;
    int          meter;
    int          bytes;
    bit          dei;
    int          pcp;
    bit          discard;
    bit          bypass;
    int          port;
    bit          metered;
    int          color;
    bit          drop;
    // command
    tbl_op_e     op;
    int          index;
    logic [TBL_DATA_WORDS-1:0][31:0] data;
    tbl_status_e status;
    bit          check_data;
    logic [TBL_DATA_WORDS-1:0][31:0] rsp_data;
  } slot_t;

  typedef enum int {
    PHASE_INIT,
    PHASE_RANDOM,
    PHASE_BOUNDARY,
    PHASE_IDLE,
    PHASE_RATE,
    PHASE_DRAIN,
    PHASE_DONE
  } phase_e;

  logic clk;
  logic rst_n;
  maint_op_t op;
  logic maint_slot;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic early_valid;
  logic [METER_W-1:0] early_index;
  logic in_valid;
  pipe_rec_t in_rec;
  logic out_valid;
  pipe_rec_t out_rec;
  family_ev_t meter_ev;
  logic clear_done;

  nt_reg_bus_if bus ();
  nt_meter_bind meter_binds ();
  nt_reg_bus_bind reg_bus_binds ();

  nt_meter #(
      .METER_COUNT(METER_COUNT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .bus        (bus.device),
      .op         (op),
      .maint_slot (maint_slot),
      .rsp_valid  (rsp_valid),
      .rsp        (rsp),
      .early_valid(early_valid),
      .early_index(early_index),
      .in_valid   (in_valid),
      .in_rec     (in_rec),
      .out_valid  (out_valid),
      .out_rec    (out_rec),
      .meter_ev   (meter_ev),
      .clear_done (clear_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  meter_model model;
  slot_t ring[RING];
  int cycle;
  int errors;
  phase_e phase;
  int phase_start;
  int last_cmd;
  int recent_meter[4];
  int random_meters[RANDOM_METERS];
  int frames_checked;
  int reads_checked;
  int color_count[3];

  // bus reads of the meter registers, one at a time
  logic [11:0] bus_queue_addr[$];
  logic [31:0] bus_queue_expect[$];
  bit bus_queue_err[$];
  int bus_queue_at[$];
  bit bus_expect_err;
  bit bus_busy;
  logic [31:0] bus_expect;
  logic [11:0] bus_addr;

  // rate windows
  int     rate_meter[RATE_METERS];
  real    rate_bps[RATE_METERS];
  bit     rate_yellow[RATE_METERS];
  longint window_bytes[RATE_METERS];
  int window_t0[RATE_METERS];
  int window_t1[RATE_METERS];
  longint level_t0[RATE_METERS];
  longint level_t1[RATE_METERS];
  int     window_reads[RATE_METERS];

  function automatic logic [3:0] ring_index(int c);
    return c[3:0];
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic longint rate_units(real bps);
    return longint'(bps / 8.0 / CYCLES_PER_SECOND * real'(longint'(1) << UNIT_SHIFT) + 0.5);
  endfunction

  function automatic model_cfg_t random_cfg();
    model_cfg_t c;
    int pick;
    for (int r = 0; r < 2; r++) begin
      longint rate;
      pick = $urandom_range(0, 9);
      case (pick)
        0: rate = 0;
        1, 2: rate = longint'($urandom_range(0, (1 << 20) - 1));
        3, 4: rate = longint'($urandom_range(0, (1 << 24) - 1));
        5, 6: rate = longint'($urandom_range(0, (1 << 28) - 1));
        default: rate = longint'($urandom_range(1, 8)) <<< UNIT_SHIFT;
      endcase
      if (r == 0) c.cir = rate;
      else c.eir = rate;
    end
    for (int b = 0; b < 2; b++) begin
      longint burst;
      pick = $urandom_range(0, 19);
      if (pick == 0) burst = 0;
      else if (pick == 1) burst = longint'($urandom_range(0, (1 << 20) - 1));
      else burst = longint'($urandom_range(64, 4000));
      if (b == 0) c.cbs = burst;
      else c.ebs = burst;
    end
    c.color_aware = 1'($urandom_range(0, 1));
    c.coupling = 1'($urandom_range(0, 1));
    c.drop_yellow = $urandom_range(0, 3) == 0;
    c.mark_red_enable = $urandom_range(0, 7) == 0;
    c.dei_yellow = 1'($urandom_range(0, 1));
    c.yellow_pcp = 8'($urandom_range(0, 255));
    return c;
  endfunction

  function automatic logic [TBL_DATA_WORDS-1:0][31:0] cfg_data(model_cfg_t c);
    logic [TBL_DATA_WORDS-1:0][31:0] data;
    data = '0;
    data[0] = 32'(c.cir);
    data[1] = 32'(c.eir);
    data[2] = 32'(c.cbs);
    data[3] = 32'(c.ebs);
    data[4] = {16'd0, c.yellow_pcp, 3'd0, c.dei_yellow, c.mark_red_enable, c.drop_yellow,
               c.coupling, c.color_aware};
    // reserved bits are ignored on a write
    data[0][31:28] = 4'($urandom);
    data[2][31:20] = 12'($urandom);
    data[4][31:16] = 16'($urandom);
    data[7] = $urandom;
    return data;
  endfunction

  function automatic slot_t empty_slot(int t);
    slot_t s;
    s = '{kind: SLOT_EMPTY, op: TBL_OP_READ, status: TBL_OK, default: 0};
    s.t = t;
    return s;
  endfunction

  // a command in slot t with its expected answer from the model
  function automatic slot_t write_slot(int t, int m, model_cfg_t c);
    slot_t s;
    s = empty_slot(t);
    s.kind = SLOT_CMD;
    s.op = TBL_OP_WRITE;
    s.index = m;
    s.data = cfg_data(c);
    s.status = TBL_OK;
    model.write(m, c, t);
    last_cmd = t;
    return s;
  endfunction

  function automatic slot_t read_slot(int t, int m);
    slot_t s;
    model_state_t level;
    model_cfg_t c;
    s = empty_slot(t);
    s.kind = SLOT_CMD;
    s.op = TBL_OP_READ;
    s.index = m;
    s.data = '0;
    last_cmd = t;
    if (m >= METER_COUNT) begin
      s.status = TBL_BAD_ARG;
      return s;
    end
    s.status = TBL_OK;
    s.check_data = 1;
    c = model.cfg[m];
    level = model.refilled(m, t);
    s.rsp_data = '0;
    s.rsp_data[0] = 32'(c.cir);
    s.rsp_data[1] = 32'(c.eir);
    s.rsp_data[2] = 32'(c.cbs);
    s.rsp_data[3] = 32'(c.ebs);
    s.rsp_data[4] = {15'd0, level.mark_red, c.yellow_pcp, 3'd0, c.dei_yellow, c.mark_red_enable,
                     c.drop_yellow, c.coupling, c.color_aware};
    s.rsp_data[5] = level.committed[31:0];
    s.rsp_data[6] = level.excess[31:0];
    s.rsp_data[7] = {4'd0, level.excess[43:32], 4'd0, level.committed[43:32]};
    bus_read(METER_READ_TIME, 32'(t), 0, t + OUT_CYCLE + 2);
    return s;
  endfunction

  function automatic slot_t bad_slot(int t);
    slot_t s;
    s = empty_slot(t);
    s.kind = SLOT_CMD;
    last_cmd = t;
    s.status = TBL_BAD_ARG;
    if ($urandom_range(0, 1) == 0) begin
      s.op = TBL_OP_ADD;
      s.index = $urandom_range(0, METER_COUNT - 1);
    end else begin
      s.op = $urandom_range(0, 1) == 0 ? TBL_OP_READ : TBL_OP_WRITE;
      s.index = $urandom_range(METER_COUNT, 65535);
    end
    return s;
  endfunction

  // a frame in slot t; the model decides it when it is metered
  function automatic slot_t frame_slot(int t, int m, int bytes, bit dei, int pcp, bit discard,
                                       bit bypass, bit meter_valid);
    slot_t s;
    s = empty_slot(t);
    s.kind = SLOT_FRAME;
    s.meter_valid = meter_valid;
    s.meter = m;
    s.bytes = bytes;
    s.dei = dei;
    s.pcp = pcp;
    s.discard = discard;
    s.bypass = bypass;
    s.port = $urandom_range(0, 8);
    s.metered = meter_valid && !discard && !bypass && m < METER_COUNT;
    if (s.metered) begin
      s.color = model.frame(m, t, bytes, dei, pcp);
      s.drop = model.dropped(m, s.color);
    end
    return s;
  endfunction

  // random phase
  function automatic slot_t random_slot(int t);
    int pick;
    int m;
    pick = $urandom_range(0, 999);
    if (t - last_cmd >= CMD_SPACING && pick < 25) begin
      m = random_meters[$urandom_range(0, RANDOM_METERS - 1)];
      if (pick < 8) return write_slot(t, m, random_cfg());
      if (pick < 22) return read_slot(t, m);
      return bad_slot(t);
    end
    if (pick < 30) begin
      slot_t s;
      s = empty_slot(t);
      s.kind = SLOT_OTHER_CMD;
      return s;
    end
    if (pick < 250) begin
      return empty_slot(t);
    end
    if ($urandom_range(0, 2) == 0) begin
      m = recent_meter[$urandom_range(0, 3)];
    end else if ($urandom_range(0, 49) == 0) begin
      m = $urandom_range(0, 4095);
    end else begin
      m = random_meters[$urandom_range(0, RANDOM_METERS - 1)];
    end
    recent_meter = {recent_meter[1:3], m};
    return frame_slot(t, m, $urandom_range(64, 2004), 1'($urandom_range(0, 1)), $urandom_range(0, 7),
                      $urandom_range(0, 9) == 0, $urandom_range(0, 19) == 0,
                      $urandom_range(0, 19) != 0);
  endfunction

  // boundary phase: two ports on one coupled meter in consecutive cycles, each frame sized at a
  // level of the model plus -1, 0 or +1 byte
  localparam int BOUNDARY_METER = 7;
  localparam int BOUNDARY_GAP = 40;

  int scenario;
  int scenario_step;
  int boundary_params[7];

  function automatic int level_bytes(int m, int t, int which);
    model_state_t s;
    s = model.refilled(m, t);
    if (which == 0) return int'(s.committed >>> UNIT_SHIFT);
    if (which == 1) return int'(s.excess >>> UNIT_SHIFT);
    return $urandom_range(64, 400);
  endfunction

  function automatic int clamp_bytes(int bytes);
    if (bytes < 64) return 64;
    if (bytes > 2004) return 2004;
    return bytes;
  endfunction

  function automatic slot_t boundary_slot(int t);
    int step;
    int rest;
    model_cfg_t c;
    step = scenario_step;
    scenario_step++;
    // order, color-aware, fill offset, first target, first offset, second target, second offset
    rest = scenario;
    for (int p = 0; p < 7; p++) begin
      int span;
      span = p <= 1 ? 2 : 3;
      boundary_params[p] = (p == 2 || p == 4 || p == 6) ? rest % span - 1 : rest % span;
      rest = rest / span;
    end
    case (step)
      0: begin
        c = '{default: 0};
        c.cir = 2 <<< UNIT_SHIFT;
        c.eir = 1 <<< UNIT_SHIFT;
        c.cbs = 300;
        c.ebs = 200;
        c.coupling = 1;
        c.color_aware = boundary_params[1] != 0;
        c.dei_yellow = 1;
        return write_slot(t, BOUNDARY_METER, c);
      end
      // the committed bucket reaches its burst at the first target frame, give or take fill
      1: return frame_slot(t, BOUNDARY_METER, 2 * BOUNDARY_GAP + boundary_params[2], 0, 0, 0, 0, 1);
      2: begin
        if (boundary_params[1] == 0) return empty_slot(t);
        return frame_slot(t, BOUNDARY_METER, 64 + 40 * boundary_params[3], 1, 0, 0, 0, 1);
      end
      BOUNDARY_GAP + 1, BOUNDARY_GAP + 2: begin
        int which;
        int offset;
        bit second;
        bit port_b;
        second = step == BOUNDARY_GAP + 2;
        which = second ? boundary_params[5] : boundary_params[3];
        offset = second ? boundary_params[6] : boundary_params[4];
        port_b = second ? boundary_params[0] == 0 : boundary_params[0] == 1;
        return frame_slot(t, BOUNDARY_METER,
                          clamp_bytes(level_bytes(BOUNDARY_METER, t, which) + offset), port_b, 0,
                          0, 0, 1);
      end
      BOUNDARY_GAP + 3: return read_slot(t, BOUNDARY_METER);
      BOUNDARY_GAP + 3 + CMD_SPACING: begin
        scenario_step = 0;
        scenario++;
        return empty_slot(t);
      end
      default: return empty_slot(t);
    endcase
  endfunction

  // idle phase: a slow meter left alone for longer than the elapsed-time field holds
  localparam int IDLE_METER = 11;
  int idle_step;

  function automatic slot_t idle_slot(int t);
    model_cfg_t c;
    int step;
    step = idle_step;
    idle_step++;
    if (step == 0) begin
      c = '{default: 0};
      c.cir = 16777;
      c.eir = 33554;
      c.cbs = 2000;
      c.ebs = 3000;
      c.coupling = 1;
      return write_slot(t, IDLE_METER, c);
    end
    if (step >= 1 && step <= 4) begin
      return frame_slot(t, IDLE_METER, 1200, 0, 0, 0, 0, 1);
    end
    if (step == 5 + CMD_SPACING) return read_slot(t, IDLE_METER);
    if (step == 5 + IDLE_CYCLES) return read_slot(t, IDLE_METER);
    if (step == 6 + IDLE_CYCLES) return frame_slot(t, IDLE_METER, 1900, 0, 0, 0, 0, 1);
    if (step == 7 + IDLE_CYCLES) return frame_slot(t, IDLE_METER, 1900, 0, 0, 0, 0, 1);
    return empty_slot(t);
  endfunction

  // rate phase: offered load far above every rate
  int rate_step;

  function automatic slot_t rate_slot(int t);
    int step;
    int k;
    model_cfg_t c;
    step = rate_step;
    rate_step++;
    if (step < RATE_METERS * CMD_SPACING) begin
      if (step % CMD_SPACING != 0) return empty_slot(t);
      k = step / CMD_SPACING;
      c = '{default: 0};
      if (rate_yellow[k]) begin
        c.cir = rate_units(rate_bps[k] / 2.0);
        c.cbs = 3000;
        c.eir = rate_units(rate_bps[k]);
        c.ebs = 3000;
      end else begin
        c.cir = rate_units(rate_bps[k]);
        c.cbs = 3000;
      end
      return write_slot(t, rate_meter[k], c);
    end
    step -= RATE_METERS * CMD_SPACING;
    // a read opens each window, another closes it
    if (step % CMD_SPACING == 0 && step / CMD_SPACING < RATE_METERS) begin
      k = step / CMD_SPACING;
      window_t0[k] = t;
      return read_slot(t, rate_meter[k]);
    end
    if (step >= RATE_WINDOW + RATE_METERS * CMD_SPACING) begin
      int rest;
      rest = step - RATE_WINDOW - RATE_METERS * CMD_SPACING;
      if (rest % CMD_SPACING == 0 && rest / CMD_SPACING < RATE_METERS) begin
        k = rest / CMD_SPACING;
        window_t1[k] = t;
        return read_slot(t, rate_meter[k]);
      end
      if (rest >= RATE_METERS * CMD_SPACING) begin
        phase = PHASE_DRAIN;
        phase_start = t;
      end
      return empty_slot(t);
    end
    if ($urandom_range(0, 3) == 0) return empty_slot(t);
    k = $urandom_range(0, RATE_METERS - 1);
    return frame_slot(t, rate_meter[k], $urandom_range(64, 1518), 0, 0, 0, 0, 1);
  endfunction

  function automatic slot_t next_slot(int t);
    case (phase)
      PHASE_RANDOM: begin
        if (t - phase_start >= RANDOM_CYCLES && t - last_cmd >= CMD_SPACING) begin
          phase = PHASE_BOUNDARY;
          phase_start = t;
          return empty_slot(t);
        end
        return random_slot(t);
      end
      PHASE_BOUNDARY: begin
        if (scenario >= 2 * 2 * 3 * 3 * 3 * 3 * 3) begin
          phase = PHASE_IDLE;
          phase_start = t;
          return empty_slot(t);
        end
        return boundary_slot(t);
      end
      PHASE_IDLE: begin
        if (idle_step > 8 + IDLE_CYCLES + CMD_SPACING) begin
          phase = PHASE_RATE;
          phase_start = t;
          return empty_slot(t);
        end
        return idle_slot(t);
      end
      PHASE_RATE: return rate_slot(t);
      PHASE_DRAIN: begin
        if (t - phase_start > 2 * RING) phase = PHASE_DONE;
        return empty_slot(t);
      end
      default: return empty_slot(t);
    endcase
  endfunction

  // drive the inputs of cycle c from the slots of cycles c, c - 8 and c - 10
  task automatic drive(int c);
    slot_t now;
    slot_t early;
    slot_t late;
    now = ring[ring_index(c)];
    op <= '0;
    maint_slot <= now.kind != SLOT_FRAME;
    if (now.kind == SLOT_CMD || now.kind == SLOT_OTHER_CMD) begin
      maint_op_t cmd;
      cmd = '0;
      cmd.kind = MAINT_UNIT_CMD;
      cmd.table_id = now.kind == SLOT_CMD ? TBL_METER : TBL_FILTER;
      cmd.op = now.op;
      cmd.index = 16'(now.index);
      cmd.data = now.data;
      op <= cmd;
    end
    early_valid <= 1'b0;
    early_index <= METER_W'($urandom);
    if (c >= EARLY_CYCLE) begin
      early = ring[ring_index(c - EARLY_CYCLE)];
      if (early.kind == SLOT_FRAME && early.meter_valid) begin
        early_valid <= 1'b1;
        early_index <= METER_W'(early.meter);
      end
    end
    in_valid <= 1'b0;
    in_rec <= '0;
    if (c >= IN_CYCLE) begin
      late = ring[ring_index(c - IN_CYCLE)];
      if (late.kind == SLOT_FRAME) begin
        in_valid <= 1'b1;
        in_rec <= frame_rec(late);
      end
    end
  endtask

  function automatic pipe_rec_t frame_rec(slot_t s);
    pipe_rec_t r;
    r = '0;
    r.port = PORT_W'(s.port);
    r.length = LEN_W'(s.bytes - 4);
    r.pcp = 3'(s.pcp);
    r.dei = s.dei;
    r.tagged_in = 1'b1;
    r.discard = s.discard;
    r.drop_reason = s.discard ? DROP_FILTER : DROP_NONE;
    r.stream_bypass = s.bypass;
    r.meter_valid = s.meter_valid;
    r.meter = METER_W'(s.meter);
    r.color = COLOR_GREEN;
    r.seq_num = SEQ_NUM_W'(s.t);
    return r;
  endfunction

  // outputs of cycle c belong to the slot of cycle c - 12
  task automatic check(int c);
    slot_t s;
    pipe_rec_t expect_rec;
    family_ev_t expect_ev;
    if (c < OUT_CYCLE) return;
    s = ring[ring_index(c - OUT_CYCLE)];
    if (out_valid !== (s.kind == SLOT_FRAME)) begin
      fail($sformatf("out_valid %b for slot %0d", out_valid, s.t));
    end
    if (s.kind == SLOT_FRAME) begin
      expect_rec = frame_rec(s);
      expect_ev = '0;
      if (s.metered) begin
        expect_rec.color = color_e'(s.color);
        if (s.drop) begin
          expect_rec.discard = 1'b1;
          expect_rec.drop_reason = DROP_METER;
        end
        expect_ev.valid = 1'b1;
        expect_ev.index = FAMILY_INDEX_W'(s.meter);
        expect_ev.bytes = (LEN_W + 1)'(s.bytes);
        expect_ev.inc[2*s.color] = 1'b1;
        expect_ev.inc[2*s.color+1] = 1'b1;
        expect_ev.inc[6] = s.drop;
        expect_ev.inc[7] = s.drop;
        expect_ev.add_bytes = 8'b1010_1010;
        color_count[s.color]++;
      end
      if (out_rec !== expect_rec) begin
        fail($sformatf("slot %0d meter %0d bytes %0d: color %0d discard %b reason %0d, expected color %0d discard %b reason %0d",
                       s.t, s.meter, s.bytes, out_rec.color, out_rec.discard, out_rec.drop_reason,
                       expect_rec.color, expect_rec.discard, expect_rec.drop_reason));
      end
      if (meter_ev.valid !== expect_ev.valid || (expect_ev.valid && meter_ev !== expect_ev)) begin
        fail($sformatf("slot %0d: counter event %h, expected %h", s.t, meter_ev, expect_ev));
      end
      frames_checked++;
      if (phase == PHASE_RATE || phase == PHASE_DRAIN) begin
        for (int k = 0; k < RATE_METERS; k++) begin
          if (s.metered && s.meter == rate_meter[k] && window_reads[k] == 1 &&
              out_rec.color == color_e'(rate_yellow[k] ? YELLOW : GREEN)) begin
            window_bytes[k] += longint'(s.bytes);
          end
        end
      end
    end else if (meter_ev.valid !== 1'b0) begin
      fail($sformatf("counter event in slot %0d without a frame", s.t));
    end
    if (rsp_valid !== (s.kind == SLOT_CMD)) begin
      fail($sformatf("rsp_valid %b for slot %0d", rsp_valid, s.t));
    end else if (s.kind == SLOT_CMD) begin
      if (rsp.status !== s.status || (s.status == TBL_OK && rsp.index !== 16'(s.index))) begin
        fail($sformatf("slot %0d: command status %0d index %0d, expected %0d %0d", s.t,
                       rsp.status, rsp.index, s.status, s.index));
      end
      if (s.check_data) begin
        reads_checked++;
        if (rsp.data !== s.rsp_data) begin
          fail($sformatf("slot %0d: read of meter %0d returned %h, expected %h", s.t, s.index,
                         rsp.data, s.rsp_data));
        end
        for (int k = 0; k < RATE_METERS; k++) begin
          longint level;
          level = rate_yellow[k] ? longint'({rsp.data[7][27:16], rsp.data[6]})
              : longint'({rsp.data[7][11:0], rsp.data[5]});
          if (phase >= PHASE_RATE && s.index == rate_meter[k] && window_reads[k] < 2) begin
            if (window_reads[k] == 0) level_t0[k] = level;
            else level_t1[k] = level;
            window_reads[k]++;
          end
        end
      end
    end
  endtask

  function automatic void bus_read(logic [11:0] addr, logic [31:0] value, bit err, int at);
    bus_queue_addr.push_back(addr);
    bus_queue_expect.push_back(value);
    bus_queue_err.push_back(err);
    bus_queue_at.push_back(at);
  endfunction

  task automatic bus_step();
    bus.rd_valid <= 1'b0;
    bus.wr_valid <= 1'b0;
    if (bus_busy && bus.rd_ack) begin
      bus_busy = 0;
      if (bus.rd_err !== bus_expect_err || (!bus_expect_err && bus.rd_data !== bus_expect)) begin
        fail($sformatf("register %h read %h err %b, expected %h", bus_addr, bus.rd_data,
                       bus.rd_err, bus_expect));
      end
    end else if (!bus_busy && bus_queue_addr.size() > 0 && bus_queue_at[0] <= cycle) begin
      bus_addr = bus_queue_addr.pop_front();
      bus_expect = bus_queue_expect.pop_front();
      bus_expect_err = bus_queue_err.pop_front();
      void'(bus_queue_at.pop_front());
      bus.rd_valid <= 1'b1;
      bus.rd_addr <= bus_addr;
      bus_busy = 1;
    end
  endtask

  task automatic report_rates();
    string names[2];
    names = '{"green", "yellow"};
    for (int k = 0; k < RATE_METERS; k++) begin
      real realized;
      real nominal;
      real error;
      int window;
      window = window_t1[k] - window_t0[k];
      realized = (real'(window_bytes[k]) + real'(level_t1[k] - level_t0[k]) /
                  real'(longint'(1) << UNIT_SHIFT)) / real'(window);
      nominal = rate_bps[k] / 8.0 / CYCLES_PER_SECOND;
      error = (realized - nominal) / nominal;
      $display("rate %s %0.1f Mb/s: window %0d cycles, realized %0.6f bytes/cycle, nominal %0.6f, error %0.5f%%",
               names[rate_yellow[k]], rate_bps[k] / 1.0e6, window, realized, nominal,
               100.0 * error);
      if (window_reads[k] != 2 || window < RATE_WINDOW) begin
        fail($sformatf("rate meter %0d: window not measured", k));
      end else if (error > RATE_TOLERANCE || error < -RATE_TOLERANCE) begin
        fail($sformatf("rate meter %0d: error %f over 0.5%%", k, error));
      end
    end
  endtask

  initial begin
    real rates[4];
    int clear_cycles;
    rates = '{100.0e6, 1.0e9, 10.0e9, 25.0e9};
    model = new();
    model.reset(METER_COUNT);
    errors = 0;
    frames_checked = 0;
    reads_checked = 0;
    color_count = '{0, 0, 0};
    bus_busy = 0;
    recent_meter = '{0, 1, 2, 3};
    for (int k = 0; k < RANDOM_METERS; k++) begin
      random_meters[k] = (k * 97 + 5) % METER_COUNT;
    end
    for (int k = 0; k < RATE_METERS; k++) begin
      rate_meter[k] = METER_COUNT - 1 - k;
      rate_bps[k] = rates[k % 4];
      rate_yellow[k] = k >= 4;
      window_bytes[k] = 0;
      window_reads[k] = 0;
    end
    scenario = 0;
    scenario_step = 0;
    idle_step = 0;
    rate_step = 0;
    for (int r = 0; r < RING; r++) ring[r] = empty_slot(0);

    rst_n = 1'b0;
    op = '0;
    maint_slot = 1'b1;
    early_valid = 1'b0;
    early_index = '0;
    in_valid = 1'b0;
    in_rec = '0;
    bus.wr_valid = 1'b0;
    bus.rd_valid = 1'b0;
    bus.wr_addr = '0;
    bus.wr_data = '0;
    bus.wr_strb = '0;
    bus.rd_addr = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cycle = 0;
    phase = PHASE_INIT;
    last_cmd = -100;
    clear_cycles = -1;
    bus_read(METER_INFO, {8'd20, 8'd24, 16'(METER_COUNT)}, 0, 0);
    bus_read(12'h008, '0, 1, 0);

    while (phase != PHASE_DONE) begin
      if (phase == PHASE_INIT && clear_done === 1'b1) begin
        clear_cycles = int'(cycle);
        phase = PHASE_RANDOM;
        phase_start = cycle;
      end
      ring[ring_index(cycle)] = phase == PHASE_INIT ? empty_slot(cycle) : next_slot(cycle);
      drive(cycle);
      bus_step();
      @(posedge clk);
      check(cycle);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles in phase %0d", cycle, phase);
      end
    end
    $display("clear done after %0d cycles", clear_cycles);
    if (clear_cycles < 0 || clear_cycles >= CLEAR_LIMIT) fail("clear too slow");
    report_rates();
    $display("%0d frames checked (%0d green, %0d yellow, %0d red), %0d reads, %0d boundary scenarios",
             frames_checked, color_count[0], color_count[1], color_count[2], reads_checked,
             scenario);
    if (bus_queue_addr.size() != 0) fail("register reads left");
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
