module nt_frer_recovery
  import nt_pkg::*;
  import nt_frer_pkg::*;
#(
    parameter int FRER_HISTORY = 32,
    parameter bit LATENT = 1'b1,
    localparam int HIST_W = FRER_HISTORY,
    localparam int IDX_W = clog2_min1(FRER_HISTORY)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic     [        TIME_W-1:0] now,
    // cycle 7: the slot's operation
    input  frer_op_e                      early_op,
    input  logic     [        FRER_W-1:0] early_index,
    input  logic                          early_has_seq,
    input  logic     [     SEQ_NUM_W-1:0] early_seq,
    input  rcv_cfg_t                      early_cfg,
    // cycle 12: decision
    input  logic                          commit_enable,
    output logic                          commit_pass,
    output logic     [FAMILY_CNT_NUM-1:0] commit_inc,
    output logic     [        HIST_W-1:0] commit_lost,
    output logic                          latent_signal,
    output rcv_cfg_t                      cur_cfg,
    output logic     [     SEQ_NUM_W-1:0] cur_recov,
    output logic     [        HIST_W-1:0] cur_history,
    output logic                          cur_take_any,
    output logic                          cur_latent_error,
    output logic     [     BALANCE_W-1:0] cur_balance,
    output logic                          clear_done
);

  localparam int FORWARD_DEPTH = 4;

  typedef struct packed {
    logic [SEQ_NUM_W-1:0] recov;
    logic [HIST_W-1:0]    history;
    logic                 take_any;
    logic [TIME_W-1:0]    pass_time;
    logic [BALANCE_W-1:0] balance;
    logic                 latent_error;
    logic [TIME_W-1:0]    test_time;
    logic [TIME_W-1:0]    latent_reset_time;
  } rcv_state_t;

  // where a received number falls against one candidate RecovSeqNum
  typedef struct packed {
    logic              zero;
    logic              one;
    logic              rogue;
    logic              nonpos;
    logic [IDX_W-1:0]  back;
    logic [IDX_W-1:0]  ahead;
    logic [HIST_W-1:0] shifted_out;
  } delta_class_t;

  typedef struct packed {
    frer_op_e             op;
    logic [FRER_W-1:0]    index;
    logic                 has_seq;
    logic [SEQ_NUM_W-1:0] seq;
  } slot_t;

  localparam int STATE_W = $bits(rcv_state_t);
  localparam int CFG_W = $bits(rcv_cfg_t);

  function automatic logic [HIST_W-1:0] history_mask(input logic [HIST_LEN_W-1:0] length);
    logic [HIST_W-1:0] mask;
    for (int bit_index = 0; bit_index < HIST_W; bit_index++) begin
      mask[bit_index] = HIST_LEN_W'(bit_index) < length;
    end
    return mask;
  endfunction

  function automatic delta_class_t classify(
      input logic [SEQ_NUM_W-1:0] seq, input logic [SEQ_NUM_W-1:0] recov,
      input logic [HIST_LEN_W-1:0] length, input logic [HIST_W-1:0] mask);
    delta_class_t result;
    logic signed [SEQ_NUM_W-1:0] difference;
    logic signed [SEQ_NUM_W:0] wide;
    logic signed [SEQ_NUM_W:0] limit;
    difference = $signed(seq - recov);
    wide = $signed({difference[SEQ_NUM_W-1], difference});
    limit = $signed({{(SEQ_NUM_W - HIST_LEN_W + 1) {1'b0}}, length});
    result.zero = difference == '0;
    result.one = difference == SEQ_NUM_W'(1);
    result.rogue = wide >= limit || wide <= -limit;
    result.nonpos = difference[SEQ_NUM_W-1] || result.zero;
    result.back = IDX_W'(-difference);
    result.ahead = IDX_W'(difference);
    result.shifted_out = mask & ~(mask >> IDX_W'(difference));
    return result;
  endfunction

  function automatic logic [BALANCE_W-1:0] balance_add(input logic [BALANCE_W-1:0] balance,
                                                       input logic [BALANCE_W-1:0] step);
    logic [BALANCE_W-1:0] sum;
    sum = balance + step;
    if (!balance[BALANCE_W-1] && !step[BALANCE_W-1] && sum[BALANCE_W-1]) begin
      sum = {1'b0, {(BALANCE_W - 1) {1'b1}}};
    end else if (balance[BALANCE_W-1] && step[BALANCE_W-1] && !sum[BALANCE_W-1]) begin
      sum = {1'b1, {(BALANCE_W - 1) {1'b0}}};
    end
    return sum;
  endfunction

  function automatic rcv_cfg_t default_cfg();
    rcv_cfg_t cfg;
    cfg = '0;
    cfg.history_len = HIST_LEN_W'(FRER_HISTORY);
    cfg.paths = PATHS_W'(2);
    return cfg;
  endfunction

  function automatic rcv_state_t fresh_state(input logic [TIME_W-1:0] time_now);
    rcv_state_t state;
    state = '0;
    state.take_any = 1'b1;
    state.pass_time = time_now;
    state.test_time = time_now;
    state.latent_reset_time = time_now;
    return state;
  endfunction

  // initialization
  logic              clearing;
  logic [FRER_W-1:0] clear_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
      clear_done <= 1'b0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == FRER_W'(FRER_COUNT - 1)) begin
        clearing   <= 1'b0;
        clear_done <= 1'b1;
      end
    end
  end

  // cycle 7: reads, and the configuration write of a write command
  logic                     cfg_write;
  logic       [ FRER_W-1:0] cfg_write_index;
  rcv_cfg_t                 cfg_write_data;
  rcv_cfg_t                 cfg_read_data;
  logic       [STATE_W-1:0] state_read_data;
  logic                     state_write;
  logic       [ FRER_W-1:0] state_write_index;
  rcv_state_t               state_write_data;

  assign cfg_write = clearing || early_op == FRER_OP_WRITE;
  assign cfg_write_index = clearing ? clear_index : early_index;
  assign cfg_write_data = clearing ? default_cfg() : early_cfg;

  nt_ram_1r1w #(
      .DEPTH(FRER_COUNT),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk            (clk),
      .write_enable   (cfg_write),
      .write_addr     (cfg_write_index),
      .write_data     (cfg_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (early_op != FRER_OP_NONE),
      .read_addr      (early_index),
      .read_data      (cfg_read_data)
  );

  nt_ram_1r1w #(
      .DEPTH(FRER_COUNT),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk            (clk),
      .write_enable   (state_write),
      .write_addr     (state_write_index),
      .write_data     (state_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (early_op != FRER_OP_NONE),
      .read_addr      (early_index),
      .read_data      (state_read_data)
  );

  // cycles 8 to 11
  slot_t      s8;
  slot_t      s9;
  slot_t      s10;
  slot_t      s11;
  slot_t      s12;
  logic       s8_cfg_written;
  rcv_cfg_t   s8_cfg_new;
  rcv_cfg_t   s8_cfg;
  rcv_cfg_t   s9_cfg;
  rcv_cfg_t   s10_cfg;
  rcv_cfg_t   s11_cfg;
  rcv_cfg_t   s12_cfg;
  rcv_state_t s9_state;
  rcv_state_t s10_state;
  rcv_state_t s11_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s8.op  <= FRER_OP_NONE;
      s9.op  <= FRER_OP_NONE;
      s10.op <= FRER_OP_NONE;
      s11.op <= FRER_OP_NONE;
      s12.op <= FRER_OP_NONE;
    end else begin
      s8.op  <= early_op;
      s9.op  <= s8.op;
      s10.op <= s9.op;
      s11.op <= s10.op;
      s12.op <= s11.op;
    end
  end

  always_ff @(posedge clk) begin
    s8.index <= early_index;
    s8.has_seq <= early_has_seq;
    s8.seq <= early_seq;
    s8_cfg_written <= early_op == FRER_OP_WRITE;
    s8_cfg_new <= early_cfg;
    {s9.index, s9.has_seq, s9.seq} <= {s8.index, s8.has_seq, s8.seq};
    {s10.index, s10.has_seq, s10.seq} <= {s9.index, s9.has_seq, s9.seq};
    {s11.index, s11.has_seq, s11.seq} <= {s10.index, s10.has_seq, s10.seq};
    {s12.index, s12.has_seq, s12.seq} <= {s11.index, s11.has_seq, s11.seq};
    s9_cfg <= s8_cfg;
    s10_cfg <= s9_cfg;
    s11_cfg <= s10_cfg;
    s12_cfg <= s11_cfg;
    s9_state <= rcv_state_t'(state_read_data);
    s10_state <= s9_state;
    s11_state <= s10_state;
  end

  assign s8_cfg = s8_cfg_written ? s8_cfg_new : cfg_read_data;

  // the last four decisions, newest first; the ram has not returned them to reads in flight
  logic       [FORWARD_DEPTH-1:0]             recent_valid;
  logic       [FORWARD_DEPTH-1:0][FRER_W-1:0] recent_index;
  rcv_state_t [FORWARD_DEPTH-1:0]             recent_state;
  logic                                       last_advance;
  logic                                       last_pass;
  logic                                       last_take_any;
  logic                                       last_change;
  rcv_state_t                                 next_state;
  logic                                       advance;
  logic                                       pass;
  logic                                       take_any_set;
  logic                                       change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[FORWARD_DEPTH-2:0], s12.op != FRER_OP_NONE};
    end
  end

  always_ff @(posedge clk) begin
    recent_index <= {recent_index[FORWARD_DEPTH-2:0], s12.index};
    recent_state <= {recent_state[FORWARD_DEPTH-2:0], next_state};
    last_advance <= advance;
    last_pass <= pass;
    last_take_any <= take_any_set;
    last_change <= change;
  end

  assign state_write = clearing || s12.op != FRER_OP_NONE;
  assign state_write_index = clearing ? clear_index : s12.index;
  assign state_write_data = clearing ? fresh_state('0) : next_state;

  // cycle 11: the state as of the decision two cycles ahead, and both deltas
  rcv_state_t                   base;
  logic         [   HIST_W-1:0] s11_mask;
  delta_class_t                 class_base;
  delta_class_t                 class_prev;
  logic         [   TIME_W-1:0] since_pass;
  logic         [   TIME_W-1:0] since_last_slot;
  logic         [   TIME_W-1:0] s12_now;
  logic         [   TIME_W-1:0] since_test;
  logic         [   TIME_W-1:0] since_latent_reset;
  logic         [BALANCE_W-1:0] balance_magnitude;

  always_comb begin
    base = s11_state;
    for (int depth = FORWARD_DEPTH - 1; depth >= 0; depth--) begin
      if (recent_valid[depth] && recent_index[depth] == s11.index) begin
        base = recent_state[depth];
      end
    end
  end

  assign s11_mask = history_mask(s11_cfg.history_len);
  assign class_base = classify(s11.seq, base.recov, s11_cfg.history_len, s11_mask);
  assign class_prev = classify(s11.seq, s12.seq, s11_cfg.history_len, s11_mask);
  assign since_pass = now - base.pass_time;
  assign since_last_slot = now - s12_now;
  assign since_test = now - base.test_time;
  assign since_latent_reset = now - base.latent_reset_time;
  assign balance_magnitude = base.balance[BALANCE_W-1] ? -base.balance : base.balance;

  logic                         s12_hit_prev;
  rcv_state_t                   s12_base;
  logic         [   HIST_W-1:0] s12_mask;
  delta_class_t                 s12_class_base;
  delta_class_t                 s12_class_prev;
  logic                         s12_timeout_due;
  logic                         s12_timeout_due_after_pass;
  logic                         s12_test_due;
  logic                         s12_out_of_bounds;
  logic                         s12_latent_reset_due;
  logic         [BALANCE_W-1:0] s12_pass_step;

  always_ff @(posedge clk) begin
    s12_hit_prev <= s12.op != FRER_OP_NONE && s12.index == s11.index;
    s12_base <= base;
    s12_mask <= s11_mask;
    s12_class_base <= class_base;
    s12_class_prev <= class_prev;
    s12_now <= now;
    s12_timeout_due_after_pass <= s11_cfg.reset_period != '0 &&
        since_last_slot >= TIME_W'(s11_cfg.reset_period);
    s12_timeout_due <= s11_cfg.reset_period != '0 && !base.take_any &&
        since_pass >= TIME_W'(s11_cfg.reset_period);
    s12_test_due <= LATENT && s11_cfg.latent_enable && s11_cfg.latent_period != '0 &&
        since_test >= TIME_W'(s11_cfg.latent_period);
    s12_out_of_bounds <= balance_magnitude > BALANCE_W'(s11_cfg.latent_diff);
    s12_latent_reset_due <= LATENT && s11_cfg.latent_enable &&
        s11_cfg.latent_reset_period != '0 &&
        since_latent_reset >= TIME_W'(s11_cfg.latent_reset_period);
    s12_pass_step <= BALANCE_W'(s11_cfg.paths) - 1'b1;
  end

  // cycle 12: the decision, one cycle of loop through the newest decision
  rcv_state_t   cur;
  delta_class_t delta;
  logic         seen;
  logic         duplicate;
  logic         timeout;
  logic         latent_steps;

  // a visit right after a decision on the same state finds the timer that decision left: the
  // one prepared, or a frame's pass one slot earlier (s12_now of that slot, sampled by cycle 11),
  // or TakeAny set; its latent steps wait for the next scan if the state changed
  always_comb begin
    timeout = s12_timeout_due;
    if (s12_hit_prev && last_take_any) begin
      timeout = 1'b0;
    end else if (s12_hit_prev && last_pass) begin
      timeout = s12_timeout_due_after_pass;
    end
  end

  assign latent_steps = !(s12_hit_prev && last_change);

  assign cur = s12_hit_prev ? recent_state[0] : s12_base;
  assign delta = s12_hit_prev && last_advance ? s12_class_prev : s12_class_base;
  assign seen = cur.history[delta.back];

  always_comb begin
    next_state = cur;
    advance = 1'b0;
    pass = 1'b0;
    take_any_set = 1'b0;
    change = 1'b0;
    duplicate = 1'b0;
    commit_pass = 1'b0;
    commit_inc = '0;
    commit_lost = '0;
    latent_signal = 1'b0;
    case (s12.op)
      FRER_OP_FRAME: begin
        if (!s12.has_seq) begin
          commit_pass = s12_cfg.take_no_seq;
          commit_inc[RCV_CNT_TAGLESS] = commit_enable;
        end else if (cur.take_any) begin
          commit_pass = 1'b1;
          advance = commit_enable;
          next_state.take_any = 1'b0;
          next_state.recov = s12.seq;
          next_state.history = s12_cfg.match ? '0 : s12_mask;
        end else if (s12_cfg.match) begin
          duplicate = delta.zero;
          commit_pass = !delta.zero;
          advance = commit_enable && commit_pass;
          commit_inc[RCV_CNT_OUT_OF_ORDER] = commit_enable && !delta.zero && !delta.one;
          next_state.recov = s12.seq;
        end else if (delta.rogue) begin
          commit_inc[RCV_CNT_ROGUE] = commit_enable;
        end else if (delta.nonpos) begin
          duplicate = seen;
          commit_pass = !seen;
          commit_inc[RCV_CNT_OUT_OF_ORDER] = commit_enable && !seen;
          next_state.history[delta.back] = 1'b1;
        end else begin
          commit_pass = 1'b1;
          advance = commit_enable;
          commit_inc[RCV_CNT_OUT_OF_ORDER] = commit_enable && !delta.one;
          commit_lost = commit_enable ? delta.shifted_out & ~cur.history : '0;
          next_state.recov = s12.seq;
          next_state.history = ((cur.history << delta.ahead) | {{(HIST_W - 1) {1'b0}}, 1'b1}) & s12_mask;
        end

        if (s12.has_seq) begin
          commit_inc[RCV_CNT_PASSED] = commit_enable && commit_pass;
          commit_inc[RCV_CNT_DISCARDED] = commit_enable && duplicate;
          if (commit_pass) begin
            next_state.pass_time = s12_now;
          end
          if (LATENT && s12_cfg.latent_enable && commit_pass) begin
            next_state.balance = balance_add(cur.balance, s12_pass_step);
          end else if (LATENT && s12_cfg.latent_enable && duplicate) begin
            next_state.balance = balance_add(cur.balance, '1);
          end
        end

        // a frame that does not take part leaves the function as it was
        if (!commit_enable || !s12.has_seq) begin
          next_state = cur;
        end else begin
          pass   = commit_pass;
          change = commit_pass || duplicate;
        end
      end

      FRER_OP_SCAN: begin
        change = 1'b1;
        if (timeout) begin
          next_state.take_any = 1'b1;
          next_state.history = '0;
          commit_inc[RCV_CNT_RESETS] = 1'b1;
          take_any_set = 1'b1;
        end
        if (latent_steps && s12_test_due) begin
          next_state.test_time = s12_now;
          latent_signal = s12_out_of_bounds;
        end
        if (latent_steps && s12_latent_reset_due) begin
          next_state.balance = '0;
          next_state.latent_error = 1'b0;
          next_state.latent_reset_time = s12_now;
          commit_inc[RCV_CNT_LATENT_RESET] = 1'b1;
        end
        if (latent_signal) begin
          next_state.latent_error = 1'b1;
        end
      end

      FRER_OP_WRITE: begin
        next_state = fresh_state(s12_now);
        take_any_set = 1'b1;
        change = 1'b1;
      end

      default: begin
      end
    endcase
  end

  assign cur_cfg = s12_cfg;
  assign cur_recov = cur.recov;
  assign cur_history = cur.history & s12_mask;
  assign cur_take_any = cur.take_any;
  assign cur_latent_error = cur.latent_error;
  assign cur_balance = cur.balance;

endmodule
