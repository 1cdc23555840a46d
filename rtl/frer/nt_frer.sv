module nt_frer
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_frer_pkg::*;
#(
    parameter int FRER_HISTORY = 32
) (
    input  logic                clk,
    input  logic                rst_n,
           nt_reg_bus_if.device bus,
    // the unit reads its own fields of the operation and of the early record
    /* verilator lint_off UNUSEDSIGNAL */
    // cycle 0: the slot's maintenance operation
    input  maint_op_t           op,
    input  logic                maint_slot,
    output logic                rsp_valid,
    output tbl_rsp_t            rsp,
    // cycle 7: the record with its stream result, for early state reads
    input  logic                early_valid,
    input  pipe_rec_t           early_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    // cycle 12 in, with the meter's verdict, cycle 13 out
    input  logic                in_valid,
    input  pipe_rec_t           in_rec,
    output logic                out_valid,
    output pipe_rec_t           out_rec,
    output family_ev_t          recovery_ev,
    output family_ev_t          individual_ev,
    output family_ev_t          seqgen_ev,
    output logic                irq_latent,
    output logic                clear_done
);

  localparam int HIST_W = FRER_HISTORY;
  localparam int LOST_W = $clog2(FRER_HISTORY + 1);
  localparam logic [11:0] ADDR_TICK = 12'h000;
  localparam logic [11:0] ADDR_LATENT = 12'h004;
  localparam logic [11:0] ADDR_SWEEPS = 12'h008;
  localparam logic [11:0] ADDR_TIME = 12'h00C;
  localparam logic [TICK_W-1:0] TICK_RESET = TICK_W'(390625);

  typedef enum logic [1:0] {
    SLOT_NONE = 2'd0,
    SLOT_SCAN = 2'd1,
    SLOT_CMD  = 2'd2
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e           kind;
    logic                 individual;
    logic [FRER_W-1:0]    index;
    logic                 seqgen;
    logic                 write;
    logic                 bad;
    logic                 state_individual;
    rcv_cfg_t             cfg;
    logic [SEQ_NUM_W-1:0] value;
  } slot_t;

  typedef struct packed {
    slot_kind_e        kind;
    logic              individual;
    logic [FRER_W-1:0] index;
    logic              seqgen;
    logic              write;
    logic              bad;
    logic              state_individual;
  } slot_tail_t;

  // registers
  logic [TICK_W-1:0] tick_cycles;
  logic [TICK_W-1:0] tick_count;
  logic [TIME_W-1:0] now;
  logic [      31:0] sweeps;
  logic              latent_flag;
  logic [FRER_W-1:0] latent_index;
  logic              latent_event;
  logic [FRER_W-1:0] latent_event_index;
  logic [      31:0] rd_value;
  logic [      11:0] wr_word;
  logic [      11:0] rd_word;

  // the two low address bits are ignored
  assign wr_word = {bus.wr_addr[11:2], 2'b00};
  assign rd_word = {bus.rd_addr[11:2], 2'b00};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_cycles <= TICK_RESET;
    end else begin
      if (bus.wr_valid && wr_word == ADDR_TICK) begin
        for (int lane = 0; lane < TICK_W / 8; lane++) begin
          if (bus.wr_strb[lane]) begin
            tick_cycles[8*lane+:8] <= bus.wr_data[8*lane+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latent_flag  <= 1'b0;
      latent_index <= '0;
    end else if (latent_event) begin
      latent_flag  <= 1'b1;
      latent_index <= latent_event_index;
    end else if (bus.wr_valid && wr_word == ADDR_LATENT && bus.wr_strb[3] && bus.wr_data[31])
    begin
      latent_flag <= 1'b0;
    end
  end

  always_comb begin
    case (rd_word)
      ADDR_TICK: rd_value = 32'(tick_cycles);
      ADDR_LATENT: rd_value = {latent_flag, 22'd0, latent_index};
      ADDR_SWEEPS: rd_value = sweeps;
      default: rd_value = 32'(now);
    endcase
  end

  nt_reg_bus_ack u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .wr_mapped(wr_word inside {ADDR_TICK, ADDR_LATENT}),
      .wr_hold  (1'b0),
      .wr_done  (1'b0),
      .rd_mapped(rd_word inside {ADDR_TICK, ADDR_LATENT, ADDR_SWEEPS, ADDR_TIME}),
      .rd_value (rd_value)
  );

  // time in ticks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      now <= '0;
    end else if (tick_count + 1'b1 >= tick_cycles) begin
      tick_count <= '0;
      now <= now + 1'b1;
    end else begin
      tick_count <= tick_count + 1'b1;
    end
  end

  // cycle 0: commands of the two tables, and the scan in every other free slot
  logic                    my_cmd;
  logic                    cmd_bad;
  rcv_cfg_t                cmd_cfg;
  logic       [SCAN_W-1:0] scan_pointer;
  logic                    scan;
  logic                    recovery_clear_done;
  logic                    individual_clear_done;
  logic                    seqgen_clear_done;
  slot_t                   s0;
  logic                    s7_valid;
  slot_t                   s7;
  slot_tail_t              s7_tail;
  logic                    s12_slot_valid;
  slot_tail_t              s12_slot;

  assign clear_done = recovery_clear_done && individual_clear_done && seqgen_clear_done;
  assign my_cmd = op.kind == MAINT_UNIT_CMD && op.table_id inside {TBL_SEQGEN, TBL_RECOVERY};
  assign cmd_cfg = rcv_cfg_from_words(op.data[2:0]);
  assign scan = maint_slot && !my_cmd && clear_done;

  always_comb begin
    cmd_bad = !(op.op inside {TBL_OP_READ, TBL_OP_WRITE}) || op.index >= 16'(FRER_COUNT);
    if (op.table_id == TBL_RECOVERY && op.op == TBL_OP_WRITE) begin
      cmd_bad = cmd_bad || cmd_cfg.history_len < HIST_LEN_W'(2) ||
          cmd_cfg.history_len > HIST_LEN_W'(FRER_HISTORY) || cmd_cfg.paths == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_pointer <= '0;
      sweeps <= '0;
    end else if (scan) begin
      scan_pointer <= scan_pointer + 1'b1;
      if (scan_pointer == '1) begin
        sweeps <= sweeps + 1'b1;
      end
    end
  end

  always_comb begin
    s0 = '0;
    s0.cfg = cmd_cfg;
    s0.value = op.data[0][SEQ_NUM_W-1:0];
    s0.state_individual = op.data[7][0];
    if (my_cmd) begin
      s0.kind = SLOT_CMD;
      s0.index = FRER_W'(op.index);
      s0.seqgen = op.table_id == TBL_SEQGEN;
      s0.write = op.op == TBL_OP_WRITE;
      s0.bad = cmd_bad;
    end else if (scan) begin
      s0.kind = SLOT_SCAN;
      s0.individual = scan_pointer[SCAN_W-1];
      s0.index = scan_pointer[FRER_W-1:0];
    end
  end

  nt_pipe_delay #(
      .WIDTH($bits(slot_t)),
      .DEPTH(7)
  ) u_slot_to_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s0.kind != SLOT_NONE),
      .in_data  (s0),
      .out_valid(s7_valid),
      .out_data (s7)
  );

  assign s7_tail = '{
          kind: s7.kind,
          individual: s7.individual,
          index: s7.index,
          seqgen: s7.seqgen,
          write: s7.write,
          bad: s7.bad,
          state_individual: s7.state_individual
      };

  nt_pipe_delay #(
      .WIDTH($bits(slot_tail_t)),
      .DEPTH(5)
  ) u_slot_to_decide (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s7_valid),
      .in_data  (s7_tail),
      .out_valid(s12_slot_valid),
      .out_data (s12_slot)
  );

  // cycle 7: operations of the three tables
  frer_op_e              seq_op;
  frer_op_e              individual_op;
  frer_op_e              gen_op;
  logic     [FRER_W-1:0] seq_index;
  logic     [FRER_W-1:0] individual_index;
  logic     [FRER_W-1:0] gen_index;
  logic                  s7_cmd;
  frer_op_e              cmd_op;

  assign s7_cmd = s7_valid && s7.kind == SLOT_CMD && !s7.bad;
  assign cmd_op = s7.write ? FRER_OP_WRITE : FRER_OP_READ;

  always_comb begin
    seq_op = FRER_OP_NONE;
    individual_op = FRER_OP_NONE;
    gen_op = FRER_OP_NONE;
    seq_index = s7.index;
    individual_index = s7.index;
    gen_index = s7.index;
    if (early_valid && early_rec.stream_hit && !early_rec.stream_bypass) begin
      seq_index = early_rec.stream.recovery;
      individual_index = early_rec.stream.indiv;
      gen_index = early_rec.stream.seqgen;
      if (early_rec.stream.recovery_valid) begin
        seq_op = FRER_OP_FRAME;
      end
      if (early_rec.stream.indiv_valid) begin
        individual_op = FRER_OP_FRAME;
      end
      if (early_rec.stream.seqgen_valid) begin
        gen_op = FRER_OP_FRAME;
      end
    end else if (s7_valid && s7.kind == SLOT_SCAN) begin
      if (s7.individual) begin
        individual_op = FRER_OP_SCAN;
      end else begin
        seq_op = FRER_OP_SCAN;
      end
    end else if (s7_cmd && s7.seqgen) begin
      gen_op = cmd_op;
    end else if (s7_cmd) begin
      seq_op = cmd_op;
      individual_op = cmd_op;
    end
  end

  // cycle 12: individual recovery, then sequence recovery, then generation
  logic                          takes_part;
  logic                          individual_enable;
  logic                          individual_ok;
  logic                          seq_enable;
  logic                          seq_ok;
  logic                          gen_enable;
  logic                          frer_discard;
  logic                          individual_pass;
  logic                          seq_pass;
  logic     [FAMILY_CNT_NUM-1:0] individual_inc;
  logic     [FAMILY_CNT_NUM-1:0] seq_inc;
  logic     [        HIST_W-1:0] individual_lost;
  logic     [        HIST_W-1:0] seq_lost;
  logic                          seq_latent;
  logic                          unused_individual_latent;
  rcv_cfg_t                      seq_cfg;
  rcv_cfg_t                      individual_cfg;
  logic     [     SEQ_NUM_W-1:0] seq_recov;
  logic     [     SEQ_NUM_W-1:0] individual_recov;
  logic     [        HIST_W-1:0] seq_history;
  logic     [        HIST_W-1:0] individual_history;
  logic                          seq_take_any;
  logic                          individual_take_any;
  logic                          seq_latent_error;
  logic                          individual_latent_error;
  logic     [     BALANCE_W-1:0] seq_balance;
  logic     [     BALANCE_W-1:0] individual_balance;
  logic     [     SEQ_NUM_W-1:0] gen_number;

  assign takes_part = in_valid && in_rec.stream_hit && !in_rec.stream_bypass && !in_rec.discard;
  assign individual_enable = takes_part && in_rec.stream.indiv_valid;
  assign individual_ok = !in_rec.stream.indiv_valid || individual_pass;
  assign seq_enable = takes_part && in_rec.stream.recovery_valid && individual_ok;
  assign seq_ok = !in_rec.stream.recovery_valid || seq_pass;
  assign gen_enable = takes_part && in_rec.stream.seqgen_valid && individual_ok && seq_ok;
  assign frer_discard = takes_part && !(individual_ok && seq_ok);

  nt_frer_recovery #(
      .FRER_HISTORY(FRER_HISTORY),
      .LATENT      (1'b0)
  ) u_individual (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .early_op        (individual_op),
      .early_index     (individual_index),
      .early_has_seq   (early_rec.rtag_in),
      .early_seq       (early_rec.rtag_seq),
      .early_cfg       (s7.cfg),
      .commit_enable   (individual_enable),
      .commit_pass     (individual_pass),
      .commit_inc      (individual_inc),
      .commit_lost     (individual_lost),
      .latent_signal   (unused_individual_latent),
      .cur_cfg         (individual_cfg),
      .cur_recov       (individual_recov),
      .cur_history     (individual_history),
      .cur_take_any    (individual_take_any),
      .cur_latent_error(individual_latent_error),
      .cur_balance     (individual_balance),
      .clear_done      (individual_clear_done)
  );

  nt_frer_recovery #(
      .FRER_HISTORY(FRER_HISTORY),
      .LATENT      (1'b1)
  ) u_recovery (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .early_op        (seq_op),
      .early_index     (seq_index),
      .early_has_seq   (early_rec.rtag_in),
      .early_seq       (early_rec.rtag_seq),
      .early_cfg       (s7.cfg),
      .commit_enable   (seq_enable),
      .commit_pass     (seq_pass),
      .commit_inc      (seq_inc),
      .commit_lost     (seq_lost),
      .latent_signal   (seq_latent),
      .cur_cfg         (seq_cfg),
      .cur_recov       (seq_recov),
      .cur_history     (seq_history),
      .cur_take_any    (seq_take_any),
      .cur_latent_error(seq_latent_error),
      .cur_balance     (seq_balance),
      .clear_done      (recovery_clear_done)
  );

  nt_frer_seqgen u_seqgen (
      .clk          (clk),
      .rst_n        (rst_n),
      .early_op     (gen_op),
      .early_index  (gen_index),
      .early_value  (s7.value),
      .commit_enable(gen_enable),
      .cur_number   (gen_number),
      .clear_done   (seqgen_clear_done)
  );

  // cycle 13: the record out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_rec <= in_rec;
    if (takes_part) begin
      if (in_rec.stream.seqgen_valid) begin
        out_rec.seq_num <= gen_number;
      end else begin
        out_rec.seq_num <= in_rec.rtag_in ? in_rec.rtag_seq : '0;
      end
    end
    if (frer_discard) begin
      out_rec.discard <= 1'b1;
      out_rec.drop_reason <= DROP_FRER;
    end
  end

  // counters: a frame's individual row on individual_ev, and its sequence row or a scan
  // visit's row on recovery_ev
  logic                      s12_scan;
  logic                      scan_individual;
  logic                      individual_count;
  logic                      seq_count;
  logic                      s13_individual_valid;
  logic [        FRER_W-1:0] s13_individual_index;
  logic [FAMILY_CNT_NUM-1:0] s13_individual_inc;
  logic [        HIST_W-1:0] s13_individual_lost;
  logic                      s13_seq_valid;
  logic [        FRER_W-1:0] s13_seq_index;
  logic [FAMILY_CNT_NUM-1:0] s13_seq_inc;
  logic [        HIST_W-1:0] s13_seq_lost;
  logic [        LOST_W-1:0] individual_lost_count;
  logic [        LOST_W-1:0] seq_lost_count;

  assign s12_scan = s12_slot_valid && s12_slot.kind == SLOT_SCAN;
  assign scan_individual = s12_scan && s12_slot.individual;
  assign individual_count = individual_enable && (individual_inc != '0 || individual_lost != '0);
  assign seq_count = s12_scan ? !s12_slot.individual && seq_inc != '0
      : seq_enable && (seq_inc != '0 || seq_lost != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s13_individual_valid <= 1'b0;
      s13_seq_valid <= 1'b0;
      seqgen_ev <= '0;
      latent_event <= 1'b0;
    end else begin
      s13_individual_valid <= individual_count;
      s13_seq_valid <= seq_count || scan_individual && individual_inc != '0;
      seqgen_ev <= '0;
      seqgen_ev.valid <= gen_enable;
      seqgen_ev.index <= FAMILY_INDEX_W'(in_rec.stream.seqgen);
      seqgen_ev.inc[SEQGEN_CNT_GENERATED] <= gen_enable;
      latent_event <= seq_latent;
    end
  end

  always_ff @(posedge clk) begin
    s13_individual_index <= in_rec.stream.indiv;
    s13_individual_inc   <= individual_inc;
    s13_individual_lost  <= individual_lost;
    if (scan_individual) begin
      s13_seq_index <= s12_slot.index;
      s13_seq_inc   <= individual_inc;
      s13_seq_lost  <= '0;
    end else begin
      s13_seq_index <= s12_scan ? s12_slot.index : in_rec.stream.recovery;
      s13_seq_inc   <= seq_inc;
      s13_seq_lost  <= seq_lost;
    end
    latent_event_index <= s12_slot.index;
  end

  always_comb begin
    individual_lost_count = '0;
    seq_lost_count = '0;
    for (int bit_index = 0; bit_index < HIST_W; bit_index++) begin
      individual_lost_count = individual_lost_count + LOST_W'(s13_individual_lost[bit_index]);
      seq_lost_count = seq_lost_count + LOST_W'(s13_seq_lost[bit_index]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recovery_ev   <= '0;
      individual_ev <= '0;
    end else begin
      recovery_ev <= '0;
      recovery_ev.valid <= s13_seq_valid;
      recovery_ev.index <= FAMILY_INDEX_W'(s13_seq_index);
      recovery_ev.inc <= s13_seq_inc;
      recovery_ev.inc[RCV_CNT_LOST] <= seq_lost_count != '0;
      recovery_ev.add_bytes[RCV_CNT_LOST] <= 1'b1;
      recovery_ev.bytes <= (LEN_W + 1)'(seq_lost_count);
      individual_ev <= '0;
      individual_ev.valid <= s13_individual_valid;
      individual_ev.index <= FAMILY_INDEX_W'(s13_individual_index);
      individual_ev.inc <= s13_individual_inc;
      individual_ev.inc[RCV_CNT_LOST] <= individual_lost_count != '0;
      individual_ev.add_bytes[RCV_CNT_LOST] <= 1'b1;
      individual_ev.bytes <= (LEN_W + 1)'(individual_lost_count);
    end
  end

  assign irq_latent = latent_event;

  // command responses
  logic                 s12_cmd;
  logic                 read_individual;
  rcv_cfg_t             read_cfg;
  logic     [2:0][31:0] read_cfg_words;

  assign s12_cmd = s12_slot_valid && s12_slot.kind == SLOT_CMD;
  assign read_individual = s12_slot.state_individual;
  assign read_cfg = read_individual ? individual_cfg : seq_cfg;
  assign read_cfg_words = rcv_cfg_to_words(read_cfg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= s12_cmd;
    end
  end

  always_ff @(posedge clk) begin
    rsp <= '0;
    rsp.index <= 16'(s12_slot.index);
    if (s12_slot.bad) begin
      rsp.status <= TBL_BAD_ARG;
    end else begin
      rsp.status <= TBL_OK;
      if (!s12_slot.write && s12_slot.seqgen) begin
        rsp.data[0] <= 32'(gen_number);
      end else if (!s12_slot.write) begin
        rsp.data[2:0] <= read_cfg_words;
        if (read_individual) begin
          rsp.data[3] <= {14'd0, individual_latent_error, individual_take_any, individual_recov};
          rsp.data[4][HIST_W-1:0] <= individual_history;
          rsp.data[5] <= 32'($signed(individual_balance));
        end else begin
          rsp.data[3] <= {14'd0, seq_latent_error, seq_take_any, seq_recov};
          rsp.data[4][HIST_W-1:0] <= seq_history;
          rsp.data[5] <= 32'($signed(seq_balance));
        end
      end
    end
  end

endmodule
