package frer_ref_pkg;

  localparam int FUNCTIONS = 512;
  localparam int ROW_COUNTERS = 8;
  localparam int SEQ_ROLE = 0;
  localparam int INDIVIDUAL_ROLE = 1;
  localparam int BALANCE_MAX = 524287;
  localparam int BALANCE_MIN = -524288;

  typedef struct {
    bit         match;
    bit         take_no_seq;
    bit         latent_enable;
    int         history;
    int         paths;
    int         reset_period;
    int         latent_diff;
    int         latent_period;
    int         latent_reset_period;
  } ref_cfg_t;

  typedef struct {
    int         recov;
    bit [31:0]  seen;
    bit         take_any;
    longint     pass_cycle;
    int         balance;
  } ref_state_t;

  typedef struct {
    bit          hit;
    bit          indiv_valid;
    int          indiv;
    bit          recovery_valid;
    int          recovery;
    bit          seqgen_valid;
    int          seqgen;
    bit          has_seq;
    int          seq;
    bit          discarded;
  } ref_frame_t;

  // recovery, individual recovery and generation as the interface reference states them
  class frer_ref;
    ref_cfg_t   cfg[FUNCTIONS];
    ref_state_t state[2][FUNCTIONS];
    longint     counters[FUNCTIONS][ROW_COUNTERS];
    int         number[FUNCTIONS];
    longint     generated[FUNCTIONS];
    int         history_max;
    longint     reset_margin;
    longint     tick_cycles;
    int         ambiguous;

    function new(int history_max);
      this.history_max = history_max;
      tick_cycles = 390625;
      reset_margin = 4096;
      ambiguous = 0;
      for (int f = 0; f < FUNCTIONS; f++) begin
        cfg[f] = '{match: 0, take_no_seq: 0, latent_enable: 0, history: history_max, paths: 2,
                   reset_period: 0, latent_diff: 0, latent_period: 0, latent_reset_period: 0};
        for (int role = 0; role < 2; role++) fresh(role, f, 0);
        for (int n = 0; n < ROW_COUNTERS; n++) counters[f][n] = 0;
        number[f] = 0;
        generated[f] = 0;
      end
    endfunction

    function void fresh(int role, int f, longint cycle);
      state[role][f].recov = 0;
      state[role][f].seen = '0;
      state[role][f].take_any = 1;
      state[role][f].pass_cycle = cycle;
      state[role][f].balance = 0;
    endfunction

    function void write_cfg(int f, ref_cfg_t c, longint cycle);
      cfg[f] = c;
      fresh(SEQ_ROLE, f, cycle);
      fresh(INDIVIDUAL_ROLE, f, cycle);
    endfunction

    // a reset timeout is certain well after the period and impossible well before it
    function void age(int role, int f, longint cycle);
      longint elapsed;
      longint period;
      if (cfg[f].reset_period == 0 || state[role][f].take_any) return;
      elapsed = cycle - state[role][f].pass_cycle;
      period = longint'(cfg[f].reset_period) * tick_cycles;
      if (elapsed >= period + reset_margin) begin
        state[role][f].take_any = 1;
        state[role][f].seen = '0;
        counters[f][6]++;
      end else if (elapsed + 2 * tick_cycles > period) begin
        ambiguous++;
      end
    endfunction

    function void age_all(longint cycle);
      for (int f = 0; f < FUNCTIONS; f++) begin
        age(SEQ_ROLE, f, cycle);
        age(INDIVIDUAL_ROLE, f, cycle);
      end
    endfunction

    // the balance saturates at the ends of 20 bits
    function int balance_limit(int balance);
      if (balance > BALANCE_MAX) return BALANCE_MAX;
      if (balance < BALANCE_MIN) return BALANCE_MIN;
      return balance;
    endfunction

    function int signed_delta(int seq, int recov);
      int d;
      d = (seq - recov) & 32'hFFFF;
      if (d >= 32768) d -= 65536;
      return d;
    endfunction

    // one function on one frame
    function bit recover(int role, int f, bit has_seq, int seq, longint cycle,
                         output int counts[ROW_COUNTERS]);
      int d;
      int len;
      bit pass;
      bit duplicate;
      ref_state_t s;
      for (int n = 0; n < ROW_COUNTERS; n++) counts[n] = 0;
      age(role, f, cycle);
      s = state[role][f];
      len = cfg[f].history;
      duplicate = 0;
      if (!has_seq) begin
        counts[5] = 1;
        return cfg[f].take_no_seq;
      end
      d = signed_delta(seq, s.recov);
      if (s.take_any) begin
        pass = 1;
        s.take_any = 0;
        s.recov = seq;
        s.seen = '0;
        if (!cfg[f].match) begin
          for (int b = 0; b < len; b++) s.seen[b] = 1;
        end
      end else if (cfg[f].match) begin
        pass = d != 0;
        duplicate = d == 0;
        if (pass && d != 1) counts[2] = 1;
        s.recov = seq;
      end else if (d >= len || d <= -len) begin
        pass = 0;
        counts[3] = 1;
      end else if (d <= 0) begin
        duplicate = s.seen[-d];
        pass = !duplicate;
        if (pass) begin
          counts[2] = 1;
          s.seen[-d] = 1;
        end
      end else begin
        pass = 1;
        if (d != 1) counts[2] = 1;
        for (int b = len - d; b < len; b++) begin
          if (!s.seen[b]) counts[4]++;
        end
        s.seen = s.seen << d;
        s.seen[0] = 1;
        for (int b = len; b < 32; b++) s.seen[b] = 0;
        s.recov = seq;
      end
      if (pass) begin
        counts[0] = 1;
        s.pass_cycle = cycle;
        if (role == SEQ_ROLE && cfg[f].latent_enable) begin
          s.balance = balance_limit(s.balance + cfg[f].paths - 1);
        end
      end else if (duplicate) begin
        counts[1] = 1;
        if (role == SEQ_ROLE && cfg[f].latent_enable) s.balance = balance_limit(s.balance - 1);
      end
      state[role][f] = s;
      return pass;
    endfunction

    // a frame in slot order: returns the discard, fills the number the frame carries
    function bit frame(ref_frame_t fr, longint cycle, output int seq_num);
      int ind_counts[ROW_COUNTERS];
      int seq_counts[ROW_COUNTERS];
      bit ind_ok;
      bit seq_ok;
      seq_num = -1;
      if (!fr.hit || fr.discarded) return fr.discarded;
      ind_ok = 1;
      seq_ok = 1;
      if (fr.indiv_valid) begin
        ind_ok = recover(INDIVIDUAL_ROLE, fr.indiv, fr.has_seq, fr.seq, cycle, ind_counts);
      end
      if (fr.recovery_valid && ind_ok) begin
        seq_ok = recover(SEQ_ROLE, fr.recovery, fr.has_seq, fr.seq, cycle, seq_counts);
      end
      // every function that decided the frame counts it in its own row
      if (fr.indiv_valid) begin
        for (int n = 0; n < ROW_COUNTERS; n++) counters[fr.indiv][n] += longint'(ind_counts[n]);
      end
      if (fr.recovery_valid && ind_ok) begin
        for (int n = 0; n < ROW_COUNTERS; n++) counters[fr.recovery][n] += longint'(seq_counts[n]);
      end
      if (fr.seqgen_valid) begin
        seq_num = number[fr.seqgen];
        if (ind_ok && seq_ok) begin
          number[fr.seqgen] = (number[fr.seqgen] + 1) & 32'hFFFF;
          generated[fr.seqgen]++;
        end
      end else begin
        seq_num = fr.has_seq ? fr.seq : 0;
      end
      return !(ind_ok && seq_ok);
    endfunction

  endclass

endpackage
