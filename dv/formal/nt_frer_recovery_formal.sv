module nt_frer_recovery_formal
  import nt_pkg::*;
  import nt_frer_pkg::*;
#(
    parameter int FRER_HISTORY = 2,
    localparam int HIST_W = FRER_HISTORY,
    localparam int PIPE_DEPTH = 5
) (
    input logic                     clk,
    input logic                     rst_n,
    input frer_op_e                 early_op,
    input logic     [   FRER_W-1:0] early_index,
    input logic                     early_has_seq,
    input logic     [SEQ_NUM_W-1:0] early_seq,
    input logic                     commit_enable,
    input logic     [   FRER_W-1:0] watch_index,
    input logic     [SEQ_NUM_W-1:0] watch_seq
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  rcv_cfg_t early_cfg;

  // sequence recovery with its default configuration, without timeouts
  always_comb begin
    early_cfg = '0;
    early_cfg.history_len = HIST_LEN_W'(FRER_HISTORY);
    early_cfg.paths = PATHS_W'(2);
  end

  logic                          commit_pass;
  logic     [FAMILY_CNT_NUM-1:0] commit_inc;
  logic     [        HIST_W-1:0] commit_lost;
  logic                          latent_signal;
  rcv_cfg_t                      cur_cfg;
  logic     [     SEQ_NUM_W-1:0] cur_recov;
  logic     [        HIST_W-1:0] cur_history;
  logic                          cur_take_any;
  logic                          cur_latent_error;
  logic     [     BALANCE_W-1:0] cur_balance;
  logic                          clear_done;

  nt_frer_recovery #(
      .FRER_HISTORY(FRER_HISTORY),
      .LATENT      (1'b0)
  ) u_recovery (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             ('0),
      .early_op        (early_op),
      .early_index     (early_index),
      .early_has_seq   (early_has_seq),
      .early_seq       (early_seq),
      .early_cfg       (early_cfg),
      .commit_enable   (commit_enable),
      .commit_pass     (commit_pass),
      .commit_inc      (commit_inc),
      .commit_lost     (commit_lost),
      .latent_signal   (latent_signal),
      .cur_cfg         (cur_cfg),
      .cur_recov       (cur_recov),
      .cur_history     (cur_history),
      .cur_take_any    (cur_take_any),
      .cur_latent_error(cur_latent_error),
      .cur_balance     (cur_balance),
      .clear_done      (clear_done)
  );

  // one watched function and sequence number, fixed after reset
  logic [   FRER_W-1:0] watch_index_q;
  logic [SEQ_NUM_W-1:0] watch_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_index_q <= watch_index;
      watch_seq_q   <= watch_seq;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (32'(early_op) <= 32'(FRER_OP_WRITE));
      assume (clear_done || early_op == FRER_OP_NONE);
    end
  end

  // the slot as it reaches the decision
  frer_op_e [PIPE_DEPTH-1:0]                op_q;
  logic     [PIPE_DEPTH-1:0][   FRER_W-1:0] index_q;
  logic     [PIPE_DEPTH-1:0]                has_seq_q;
  logic     [PIPE_DEPTH-1:0][SEQ_NUM_W-1:0] seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q <= {PIPE_DEPTH{FRER_OP_NONE}};
    end else begin
      op_q <= {op_q[PIPE_DEPTH-2:0], early_op};
    end
    index_q <= {index_q[PIPE_DEPTH-2:0], early_index};
    has_seq_q <= {has_seq_q[PIPE_DEPTH-2:0], early_has_seq};
    seq_q <= {seq_q[PIPE_DEPTH-2:0], early_seq};
  end

  frer_op_e                    op;
  logic                        watched;
  logic                        passed;
  logic signed [SEQ_NUM_W-1:0] distance;

  assign op = op_q[PIPE_DEPTH-1];
  assign watched = index_q[PIPE_DEPTH-1] == watch_index_q;
  assign passed = op == FRER_OP_FRAME && has_seq_q[PIPE_DEPTH-1] && commit_enable &&
      commit_pass && watched;
  assign distance = $signed(seq_q[PIPE_DEPTH-1] - watch_seq_q);

  // the watched number is in the history from its pass until a pass at least a history length
  // ahead of it, and the first pass after a write takes any number
  logic fresh_q;
  logic held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      held_q  <= 1'b0;
    end else if (op == FRER_OP_WRITE && watched) begin
      fresh_q <= 1'b1;
      held_q  <= 1'b0;
    end else if (passed) begin
      fresh_q <= 1'b0;
      if (distance == '0) begin
        held_q <= 1'b1;
      end else if (fresh_q || 32'(distance) >= FRER_HISTORY && !distance[SEQ_NUM_W-1]) begin
        held_q <= 1'b0;
      end
    end
  end

  // a number passes at most once while it is in the history
  always @(posedge clk) begin
    if (rst_n && passed && distance == '0) begin
      assert (fresh_q || !held_q);
    end
  end

  // The watched function's state in the ram, with every decision before this cycle written. The
  // assertions on it below are the invariant that makes the property inductive.
  localparam int STATE_W = SEQ_NUM_W + HIST_W + 3 * TIME_W + BALANCE_W + 2;
  localparam int RECOV_LSB = STATE_W - SEQ_NUM_W;
  localparam int HISTORY_LSB = RECOV_LSB - HIST_W;
  localparam int TAKE_ANY_BIT = HISTORY_LSB - 1;

  logic [  STATE_W-1:0] stored;
  logic [SEQ_NUM_W-1:0] stored_recov;
  logic [   HIST_W-1:0] stored_history;
  logic                 stored_take_any;
  logic [SEQ_NUM_W-1:0] held_back;
  logic                 cleared;

  assign stored = u_recovery.u_state_ram.g_flops.mem[watch_index_q];
  assign stored_recov = stored[RECOV_LSB+:SEQ_NUM_W];
  assign stored_history = stored[HISTORY_LSB+:HIST_W];
  assign stored_take_any = stored[TAKE_ANY_BIT];
  assign held_back = stored_recov - watch_seq_q;
  assign cleared = u_recovery.clear_done ||
      (u_recovery.clearing && u_recovery.clear_index > watch_index_q);

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_recovery.s12.op == op);
      if (op != FRER_OP_NONE) begin
        assert (u_recovery.s12.index == index_q[PIPE_DEPTH-1]);
        assert (u_recovery.s12.seq == seq_q[PIPE_DEPTH-1]);
        assert (u_recovery.s12.has_seq == has_seq_q[PIPE_DEPTH-1]);
      end
      assert (!held_q || !fresh_q);
      if (cleared) begin
        assert (u_recovery.u_cfg_ram.g_flops.mem[watch_index_q] == early_cfg);
        assert (stored_take_any == fresh_q);
        if (held_q) begin
          assert (32'(held_back) < FRER_HISTORY);
          assert (stored_history[held_back[clog2_min1(FRER_HISTORY)-1:0]]);
        end
        if (op != FRER_OP_NONE && watched) begin
          assert (STATE_W'(u_recovery.cur) == stored);
        end
      end
    end
  end

endmodule
