module nt_meter
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_meter_pkg::*;
#(
    parameter  int METER_COUNT = 1024,
    localparam int INDEX_W     = $clog2(METER_COUNT)
) (
    input  logic                              clk,
    input  logic                              rst_n,
           nt_reg_bus_if.device               bus,
    // cycle 0: the slot's maintenance operation; other tables' fields pass by
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_op_t                         op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              maint_slot,
    output logic                              rsp_valid,
    output tbl_rsp_t                          rsp,
    // cycle 8: the meter a frame will use
    input  logic                              early_valid,
    input  logic                [METER_W-1:0] early_index,
    // cycle 10 in, cycle 12 out
    input  logic                              in_valid,
    input  pipe_rec_t                         in_rec,
    output logic                              out_valid,
    output pipe_rec_t                         out_rec,
    output family_ev_t                        meter_ev,
    output logic                              clear_done
);

  localparam int ENTRY_W = $bits(meter_entry_t);
  localparam int CMD_DELAY = 8;
  localparam logic [TIME_W-1:0] READ_CYCLE = 9;
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = '1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PART_W-1:0] part_t;

  // cycle count, the meters' clock
  logic [TIME_W-1:0] cycle_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  // commands: one is in flight at a time, so its fields wait in one register
  logic                       cmd_take;
  logic       [CMD_DELAY-1:0] cmd_delay;
  tbl_op_e                    cmd_op;
  index_t                     cmd_index;
  logic                       cmd_ok;
  meter_cfg_t                 cmd_cfg;

  assign cmd_take = maint_slot && op.kind == MAINT_UNIT_CMD && op.table_id == TBL_METER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_delay <= '0;
    end else begin
      cmd_delay <= {cmd_delay[CMD_DELAY-2:0], cmd_take};
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_op <= op.op;
      cmd_index <= index_t'(op.index);
      cmd_ok <= op.index < 16'(METER_COUNT) && op.op inside {TBL_OP_READ, TBL_OP_WRITE};
      cmd_cfg <= cfg_from_data(op.data);
    end
  end

  // Reset clear, one row of every tile a cycle. It runs over the last 128 meters, which take every
  // row of a tile once, and ends at the last meter.
  localparam int CLEAR_ROWS = ram_clear_rows(METER_COUNT);

  logic   clearing;
  index_t clear_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= index_t'(METER_COUNT - CLEAR_ROWS);
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == index_t'(METER_COUNT - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign clear_done = !clearing;

  // cycle 8: what this position does. Positions without a frame or command refresh the meters
  // in turn, which keeps the elapsed time of every meter far below its saturation.
  pos_kind_e p8_kind;
  index_t    p8_index;
  index_t    refresh_index;

  always_comb begin
    p8_kind  = POS_IDLE;
    p8_index = refresh_index;
    if (clearing) begin
      p8_kind = POS_IDLE;
    end else if (early_valid) begin
      p8_index = index_t'(early_index);
      p8_kind  = {1'b0, early_index} < (METER_W + 1)'(METER_COUNT) ? POS_FRAME : POS_IDLE;
    end else if (cmd_delay[CMD_DELAY-1]) begin
      p8_index = cmd_index;
      if (!cmd_ok) begin
        p8_kind = POS_BAD;
      end else if (cmd_op == TBL_OP_WRITE) begin
        p8_kind = POS_WRITE;
      end else begin
        p8_kind = POS_READ;
      end
    end else begin
      p8_kind = POS_REFRESH;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_index <= '0;
    end else if (p8_kind == POS_REFRESH) begin
      refresh_index <= refresh_index == index_t'(METER_COUNT - 1) ? '0 : refresh_index + 1'b1;
    end
  end

  // meter ram
  logic         ram_write_enable;
  index_t       ram_write_addr;
  meter_entry_t ram_write_data;
  meter_entry_t ram_read_data;

  // pipeline positions
  pos_kind_e    p9_kind;
  index_t       p9_index;
  pos_kind_e    p10_kind;
  index_t       p10_index;
  pos_kind_e    p11_kind;
  index_t       p11_index;
  pos_kind_e    p12_kind;
  index_t       p12_index;
  index_t       p13_index;
  logic         w11;
  logic         w12;
  logic         w13;
  meter_cfg_t   p10_cfg;
  meter_cfg_t   p11_cfg;
  meter_entry_t p12_entry;
  meter_cfg_t   p13_cfg;
  meter_state_t p13_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p9_kind  <= POS_IDLE;
      p10_kind <= POS_IDLE;
      p11_kind <= POS_IDLE;
      p12_kind <= POS_IDLE;
    end else begin
      p9_kind  <= p8_kind;
      p10_kind <= p9_kind;
      p11_kind <= p10_kind;
      p12_kind <= p11_kind;
    end
  end

  always_ff @(posedge clk) begin
    p9_index  <= p8_index;
    p10_index <= p9_index;
    p11_index <= p10_index;
    p12_index <= p11_index;
    p13_index <= p12_index;
  end

  // cycle 10: a frame writes its meter only when it takes tokens
  logic take10;
  logic w10;

  assign take10 = p10_kind == POS_FRAME && in_valid && in_rec.meter_valid && !in_rec.discard &&
      !in_rec.stream_bypass;
  assign w10 = take10 || p10_kind == POS_REFRESH || p10_kind == POS_WRITE;

  // cycle 9: the nearest write in flight decides the configuration and the elapsed time. The
  // levels of writes one and two ahead are not known yet and join in cycles 10 and 11.
  logic         [NEAR_WRITES:1] near_hit;
  logic         [NEAR_WRITES:1] near_first;
  meter_cfg_t                   cfg9;
  meter_state_t                 state9;
  logic         [ELAPSED_W-1:0] elapsed9;
  logic         [  STAMP_W-1:0] stamp9;
  logic         [  STAMP_W-1:0] since9;

  assign near_hit[1] = w10 && p10_index == p9_index;
  assign near_hit[2] = w11 && p11_index == p9_index;
  assign near_hit[3] = w12 && p12_index == p9_index;
  assign near_hit[4] = w13 && p13_index == p9_index;
  assign near_first = near_hit & (~near_hit + 1'b1);

  assign stamp9 = cycle_count[STAMP_W-1:0];
  assign since9 = stamp9 - ram_read_data.stamp;

  always_comb begin
    cfg9 = ram_read_data.cfg;
    state9 = ram_read_data.state;
    elapsed9 = since9 > STAMP_W'(ELAPSED_MAX) ? ELAPSED_MAX : ELAPSED_W'(since9);
    if (near_first[1]) begin
      cfg9 = p10_cfg;
      elapsed9 = ELAPSED_W'(1);
    end else if (near_first[2]) begin
      cfg9 = p11_cfg;
      elapsed9 = ELAPSED_W'(2);
    end else if (near_first[3]) begin
      cfg9 = p12_entry.cfg;
      state9 = p12_entry.state;
      elapsed9 = ELAPSED_W'(3);
    end else if (near_first[4]) begin
      cfg9 = p13_cfg;
      state9 = p13_state;
      elapsed9 = ELAPSED_W'(4);
    end
    if (p9_kind == POS_WRITE) begin
      cfg9 = cmd_cfg;
    end
  end

  // refill products in two halves of the elapsed time
  logic [ELAPSED_HALF_W-1:0] elapsed_low;
  logic [ELAPSED_HALF_W-1:0] elapsed_high;

  assign elapsed_low  = elapsed9[ELAPSED_HALF_W-1:0];
  assign elapsed_high = elapsed9[ELAPSED_W-1:ELAPSED_HALF_W];

  part_t                      p10_committed_low;
  part_t                      p10_committed_high;
  part_t                      p10_excess_low;
  part_t                      p10_excess_high;
  meter_state_t               p10_state;
  logic                       p10_late1;
  logic                       p10_late2;
  logic         [STAMP_W-1:0] p10_stamp;
  logic         [ TIME_W-1:0] p10_time;

  always_ff @(posedge clk) begin
    p10_cfg <= cfg9;
    p10_state <= state9;
    p10_late1 <= near_first[1];
    p10_late2 <= near_first[2];
    p10_stamp <= stamp9;
    p10_time <= cycle_count - READ_CYCLE;
    p10_committed_low <= part_t'(elapsed_low * cfg9.cir);
    p10_committed_high <= part_t'(elapsed_high * cfg9.cir);
    p10_excess_low <= part_t'(elapsed_low * cfg9.eir);
    p10_excess_high <= part_t'(elapsed_high * cfg9.eir);
  end

  // cycle 10: terms formed ahead of the loop, levels of the write two ahead
  logic         [FRAME_BYTES_W-1:0] bytes10;
  meter_terms_t                     terms10;
  logic                             yellow_in10;

  assign bytes10 = FRAME_BYTES_W'(in_rec.length) + FRAME_BYTES_W'(FCS_BYTES);
  assign yellow_in10 = p10_cfg.color_aware &&
      ((p10_cfg.dei_yellow && in_rec.dei) || p10_cfg.yellow_pcp[in_rec.pcp]);

  nt_meter_terms u_terms (
      .committed_low (p10_committed_low),
      .committed_high(p10_committed_high),
      .excess_low    (p10_excess_low),
      .excess_high   (p10_excess_high),
      .cbs           (p10_cfg.cbs),
      .ebs           (p10_cfg.ebs),
      .frame_bytes   (bytes10),
      .terms         (terms10)
  );

  meter_state_t                     p11_state;
  meter_terms_t                     p11_terms;
  logic                             p11_late1;
  logic                             p11_take;
  logic                             p11_green_in;
  logic         [FRAME_BYTES_W-1:0] p11_bytes;
  logic         [      STAMP_W-1:0] p11_stamp;
  logic         [       TIME_W-1:0] p11_time;
  logic                             p11_valid;
  pipe_rec_t                        p11_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w11 <= 1'b0;
      p11_valid <= 1'b0;
      p11_take <= 1'b0;
    end else begin
      w11 <= w10;
      p11_valid <= in_valid;
      p11_take <= take10;
    end
  end

  always_ff @(posedge clk) begin
    p11_cfg <= p10_cfg;
    p11_state <= p10_late2 ? p12_entry.state : p10_state;
    p11_terms <= terms10;
    p11_late1 <= p10_late1;
    p11_green_in <= !yellow_in10;
    p11_bytes <= bytes10;
    p11_stamp <= p10_stamp;
    p11_time <= p10_time;
    p11_rec <= in_rec;
  end

  // cycle 11: the loop, fed by the write one ahead when there is one
  meter_state_t old11;
  meter_state_t marked11;
  meter_state_t state11;
  color_e       color11;
  logic         drop11;
  pipe_rec_t    rec11;

  assign old11 = p11_late1 ? p12_entry.state : p11_state;

  nt_meter_mark u_mark (
      .old_state      (old11),
      .terms          (p11_terms),
      .coupling       (p11_cfg.coupling),
      .mark_red_enable(p11_cfg.mark_red_enable),
      .consume        (p11_take),
      .green_in       (p11_green_in),
      .color          (color11),
      .new_state      (marked11)
  );

  always_comb begin
    state11 = marked11;
    if (p11_kind == POS_WRITE) begin
      state11.committed = burst_level(p11_cfg.cbs);
      state11.excess = burst_level(p11_cfg.ebs);
      state11.mark_red = 1'b0;
    end
  end

  assign drop11 = color11 == COLOR_RED || (color11 == COLOR_YELLOW && p11_cfg.drop_yellow);

  always_comb begin
    rec11 = p11_rec;
    if (p11_take) begin
      rec11.color = color11;
      if (drop11) begin
        rec11.discard = 1'b1;
        rec11.drop_reason = DROP_METER;
      end
    end
  end

  // cycle 12: verdict, counters, write back, answer
  logic                          p12_valid;
  pipe_rec_t                     p12_rec;
  logic                          p12_take;
  color_e                        p12_color;
  logic                          p12_drop;
  logic      [FRAME_BYTES_W-1:0] p12_bytes;
  logic      [       TIME_W-1:0] p12_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w12 <= 1'b0;
      w13 <= 1'b0;
      p12_valid <= 1'b0;
      p12_take <= 1'b0;
    end else begin
      w12 <= w11;
      w13 <= w12;
      p12_valid <= p11_valid;
      p12_take <= p11_take;
    end
  end

  always_ff @(posedge clk) begin
    p12_entry <= '{cfg: p11_cfg, state: state11, stamp: p11_stamp};
    p12_rec   <= rec11;
    p12_color <= color11;
    p12_drop  <= drop11;
    p12_bytes <= p11_bytes;
    p12_time  <= p11_time;
    p13_cfg   <= p12_entry.cfg;
    p13_state <= p12_entry.state;
  end

  assign out_valid = p12_valid;
  assign out_rec   = p12_rec;

  always_comb begin
    meter_ev = '0;
    meter_ev.valid = p12_take;
    meter_ev.index = FAMILY_INDEX_W'(p12_index);
    meter_ev.bytes = p12_bytes;
    case (p12_color)
      COLOR_GREEN: begin
        meter_ev.inc[MCNT_GREEN_FRAMES] = 1'b1;
        meter_ev.inc[MCNT_GREEN_BYTES]  = 1'b1;
      end
      COLOR_YELLOW: begin
        meter_ev.inc[MCNT_YELLOW_FRAMES] = 1'b1;
        meter_ev.inc[MCNT_YELLOW_BYTES]  = 1'b1;
      end
      default: begin
        meter_ev.inc[MCNT_RED_FRAMES] = 1'b1;
        meter_ev.inc[MCNT_RED_BYTES]  = 1'b1;
      end
    endcase
    meter_ev.inc[MCNT_DROP_FRAMES] = p12_drop;
    meter_ev.inc[MCNT_DROP_BYTES] = p12_drop;
    meter_ev.add_bytes[MCNT_GREEN_BYTES] = 1'b1;
    meter_ev.add_bytes[MCNT_YELLOW_BYTES] = 1'b1;
    meter_ev.add_bytes[MCNT_RED_BYTES] = 1'b1;
    meter_ev.add_bytes[MCNT_DROP_BYTES] = 1'b1;
  end

  logic [31:0] flags11;

  always_comb begin
    flags11 = '0;
    flags11[0] = p11_cfg.color_aware;
    flags11[1] = p11_cfg.coupling;
    flags11[2] = p11_cfg.drop_yellow;
    flags11[3] = p11_cfg.mark_red_enable;
    flags11[4] = p11_cfg.dei_yellow;
    flags11[15:8] = p11_cfg.yellow_pcp;
    flags11[FLAG_MARK_RED] = state11.mark_red;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= p11_kind inside {POS_WRITE, POS_READ, POS_BAD};
    end
  end

  always_ff @(posedge clk) begin
    if (p11_kind inside {POS_WRITE, POS_READ, POS_BAD}) begin
      rsp.status <= p11_kind == POS_BAD ? TBL_BAD_ARG : TBL_OK;
      rsp.index  <= 16'(p11_index);
      rsp.data   <= '0;
      if (p11_kind != POS_BAD) begin
        rsp.data[DATA_CIR] <= 32'(p11_cfg.cir);
        rsp.data[DATA_EIR] <= 32'(p11_cfg.eir);
        rsp.data[DATA_CBS] <= 32'(p11_cfg.cbs);
        rsp.data[DATA_EBS] <= 32'(p11_cfg.ebs);
        rsp.data[DATA_FLAGS] <= flags11;
        rsp.data[DATA_COMMITTED] <= state11.committed[31:0];
        rsp.data[DATA_EXCESS] <= state11.excess[31:0];
        rsp.data[DATA_HIGH] <= {
          4'd0, state11.excess[LEVEL_W-1:32], 4'd0, state11.committed[LEVEL_W-1:32]
        };
      end
    end
  end

  // write back; the clear owns the port until initialization ends
  always_comb begin
    ram_write_enable = w12;
    ram_write_addr   = p12_index;
    ram_write_data   = p12_entry;
    if (clearing) begin
      ram_write_enable = 1'b1;
      ram_write_addr   = clear_index;
      ram_write_data   = '0;
    end
  end

  nt_ram_1r1w #(
      .DEPTH(METER_COUNT),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk            (clk),
      .write_enable   (ram_write_enable),
      .write_addr     (ram_write_addr),
      .write_data     (ram_write_data),
      .write_all_tiles(clearing),
      .read_enable    (p8_kind inside {POS_FRAME, POS_REFRESH, POS_WRITE, POS_READ}),
      .read_addr      (p8_index),
      .read_data      (ram_read_data)
  );

  // registers
  logic [TIME_W-1:0] read_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_time <= '0;
    end else if (p12_kind == POS_READ) begin
      read_time <= p12_time;
    end
  end

  nt_meter_regs #(
      .METER_COUNT(METER_COUNT)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .read_time(read_time)
  );

endmodule
