module tb_nt_buffer
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int POOL_CELLS = TOTAL_CELLS
);

  localparam int NUM_BANKS = NUM_PORTS / 2;
  localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1;
  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int BANK_CELLS = POOL_CELLS / NUM_BANKS;
  localparam int POOL_RATIO = TOTAL_CELLS / POOL_CELLS;
  localparam int MAX_STORED = MAX_FRAME_LIMIT - FCS_BYTES;
  localparam int QUALIFY_BYTES = MIN_FRAME - FCS_BYTES;
  localparam int VERDICT_MIN = 16;
  localparam int VERDICT_MAX = 40;
  localparam int VERDICT_LIMIT = 50;
  localparam int HOLD_VERDICT_CYCLES = 1500;
  localparam int CLASSIFY_LATENCY = ADMIT_LATENCY;
  localparam int SPARE_DEPTH = 2;
  localparam int STRIPE_SHORT_FRAMES = 1024;
  localparam int STRIPE_RELEASE = 12000;
  localparam int STRIPE_LONG_START = 32000;
  localparam int STRIPE_LONG_CELLS = 60;
  localparam int STRIPE_RUN = 62000;
  localparam int LINE_GAP = 1;
  localparam int MIN_FRAGMENT_BEATS = 8;
  localparam int REQUEST_SPACING = 10;
  localparam int TIGHT_HEADROOM = POOL_CELLS - 1535;
  localparam int HEADROOM_STEPS = 8;
  localparam int HEADROOM_STEP_CYCLES = 700;
  localparam int HEADROOM_MAX_BYTES = 6 * CELL_BYTES;

  typedef enum int {
    SCEN_RANDOM,
    SCEN_ALIGN,
    SCEN_IMBALANCE,
    SCEN_FLOOD,
    SCEN_LINE,
    SCEN_HOLD,
    SCEN_STRIPE,
    SCEN_HEADROOM
  } scenario_e;

  typedef struct {
    int         channel;
    int         length;
    rx_err_e    err;
    int         cells;
    int         eop_cycle;
    frame_t     handle;
    port_mask_t dest;
    tclass_t    tclass[MAX_DEST];
    bit         drop;
    bit         conforming;
    int         copies;
    int         copies_left;
  } frame_rec_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  cfg_t dut_cfg;
  port_mask_t desc_avail;

  nt_rx_bus_if #(.N(NUM_CHANNELS)) rx ();
  nt_wr_done_if #(.N(NUM_CHANNELS)) wr_done ();
  nt_verdict_if verdict ();
  nt_admit_if admit ();
  nt_bank_rd_if #(.NB(NUM_BANKS)) bank_rd ();
  nt_free_if #(.NB(NUM_BANKS)) free ();
  nt_credit_if #(.N(NUM_CHANNELS)) credit ();
  logic clear_done;

  nt_buffer #(
      .NUM_PORTS (NUM_PORTS),
      .POOL_CELLS(POOL_CELLS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (dut_cfg),
      .rx        (rx.sink),
      .wr_done   (wr_done.source),
      .verdict   (verdict.sink),
      .admit     (admit.server),
      .desc_avail(desc_avail),
      .bank_rd   (bank_rd.server),
      .free      (free.sink),
      .credit    (credit.sink),
      .clear_done(clear_done)
  );

  nt_common_bind common_binds ();
  nt_buf_bind buf_binds ();

  // internal state read for the end-of-run checks
  int free_count_now[NUM_BANKS];
  int bank_return_wait[NUM_BANKS];
  int spare_now[NUM_CHANNELS][NUM_BANKS];
  int pending_now[NUM_CHANNELS];
  int wait_now[NUM_PORTS+1];
  int pool_now;
  int bank_now[NUM_BANKS];
  int port_now[MAX_DEST];
  int queue_now[MAX_DEST][NUM_CLASSES];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_free_peek
    assign free_count_now[b] = int'(u_dut.g_bank[b].u_free.free_count);
    assign bank_return_wait[b] = u_dut.g_bank[b].u_free.free_check.longest_return_wait;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_write_peek
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign spare_now[c][b] = int'(u_dut.g_write[c].u_write.spare_count_q[b]);
    end
    assign pending_now[c] = int'(u_dut.g_write[c].u_write.pend_used);
  end

  for (genvar l = 0; l <= NUM_PORTS; l++) begin : g_line_peek
    assign wait_now[l] = int'(u_dut.g_line[l].u_line.line_check.longest_wait);
  end

  always_comb begin
    pool_now = int'(u_dut.u_admit.pool_count);
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_now[b] = int'(u_dut.u_admit.u_bank.bank_count[b]);
    end
    for (int q = 0; q < MAX_DEST; q++) begin
      port_now[q] = int'(u_dut.u_admit.port_count[q]);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_now[q][c] = int'(u_dut.u_admit.queue_count[q][c]);
      end
    end
  end

  // run settings
  scenario_e scenario;
  // the headroom scenario steps HEADROOM_CELLS between cycles, so the step is written nonblocking
  logic [CELL_COUNT_W-1:0] headroom_step;
  int headroom_index;

  always_comb begin
    dut_cfg = cfg;
    if (scenario == SCEN_HEADROOM) begin
      dut_cfg.headroom_cells = headroom_step;
    end
  end

  bit full_rate_frees;
  bit tight_banks;
  // a bank that held its read in cycle c sees no free in cycle c + 3, as from the egress block
  logic [NUM_BANKS-1:0] hold_seen[3];
  int run_cycles;
  int drain_cycles;
  int reset_cycle;
  int cycle;
  int errors;

  // statistics
  int frames_sent;
  int frames_nobuf;
  int frames_enqueued;
  int frames_dropped;
  int copies_refused;
  int bank_refused;
  int copies_read;
  int conforming_lost;
  int max_imbalance;
  int max_write_wait;
  int late_verdicts;
  int step_requests[HEADROOM_STEPS];
  int step_admitted[HEADROOM_STEPS];

  function automatic bit port_present(int q);
    return q < NUM_PORTS || q == HOST_PORT;
  endfunction

  // headroom steps around the size of the buffer: a two-cell frame fits an empty buffer, the pool
  // limit at one and at zero, the bank limit at zero and below, the largest field value, bank limits
  // of a few cells, and the reset value
  function automatic int headroom_of_step(int step);
    case (step)
      0: return POOL_CELLS - 2;
      1: return POOL_CELLS - 1;
      2: return POOL_CELLS;
      3: return POOL_CELLS + NUM_BANKS - 1;
      4: return POOL_CELLS + NUM_BANKS;
      5: return (1 << CELL_COUNT_W) - 1;
      6: return POOL_CELLS - 4 * NUM_BANKS - 1;
      default: return 4096;
    endcase
  endfunction

  // steps whose limits refuse every frame of two cells or more, the reset value too where it is the
  // whole pool
  function automatic bit step_refuses_all(int step);
    return headroom_of_step(step) >= POOL_CELLS - 1;
  endfunction

  function automatic logic [7:0] frame_byte(int id, int index);
    return 8'(id * 37 + index * 11 + (index >> 8) * 5 + (id >> 8));
  endfunction

  function automatic int stored_cells(int length);
    return (length >= QUALIFY_BYTES) ? (length + CELL_BYTES - 1) / CELL_BYTES : 0;
  endfunction

  // idle cycles after a frame at line rate: preamble, minimum mean gap and FCS on the wire
  function automatic int line_gap(int length);
    return (length + FCS_BYTES + 20 + 7) / 8 - (length + 7) / 8;
  endfunction

  function automatic int reader_of_port(int q);
    return (q == HOST_PORT) ? HOST_CHANNEL : 2 * q;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $fatal(1, "FAIL: too many errors");
    end
  endtask

  // frames, by id
  frame_rec_t frames[int];
  int next_id;

  // receive drivers
  int rx_id[NUM_CHANNELS];
  int rx_offset[NUM_CHANNELS];
  int rx_gap[NUM_CHANNELS];
  bit rx_busy[NUM_CHANNELS];
  int rx_start_at[NUM_CHANNELS];
  int rx_last_id[NUM_CHANNELS];

  // a port's line: the channel of its last beat, whether that beat ended a frame, the idle
  // cycles since, and the beats of the preemptable fragment in progress
  int line_last[NUM_PORTS];
  bit line_last_eop[NUM_PORTS];
  int line_idle[NUM_PORTS];
  int line_fragment[NUM_PORTS];
  int line_request[NUM_PORTS+1];

  // classification: frames awaiting their verdict, per channel in order
  int verdict_queue[NUM_CHANNELS][$];
  int verdict_due[NUM_CHANNELS][$];
  int last_due[NUM_CHANNELS];
  int pick_id[CLASSIFY_LATENCY+1];
  bit pick_valid[CLASSIFY_LATENCY+1];
  bit pick_admit[CLASSIFY_LATENCY+1];
  port_mask_t expect_admit[CLASSIFY_LATENCY+1];
  port_mask_t desc_next;

  // admission model, with credits and frees visible two cycles after they are driven
  int model_queue[MAX_DEST][NUM_CLASSES];
  int model_port[MAX_DEST];
  int model_pool;
  int model_bank[NUM_BANKS];
  int late_queue[2][MAX_DEST][NUM_CLASSES];
  int late_port[2][MAX_DEST];
  int late_pool[2];
  int late_bank[2][NUM_BANKS];
  bit refused_by_bank[CLASSIFY_LATENCY+1];
  int pick_step[CLASSIFY_LATENCY+1];

  // egress: queues of copies per port, one reader per port
  int egress_queue[MAX_DEST][$];
  bit port_blocked[MAX_DEST];
  int reader_id[MAX_DEST];
  bit reader_busy[MAX_DEST];
  int reader_issued[MAX_DEST];
  int reader_done[MAX_DEST];
  int reader_link[MAX_DEST][64];
  bit reader_link_known[MAX_DEST][64];
  int reader_pace[MAX_DEST];
  int read_count[int];
  int owner[NUM_BANKS][BANK_CELLS];

  // reads in flight: reader and cell number, two cycles deep
  int inflight_port[3][NUM_BANKS];
  int inflight_k[3][NUM_BANKS];
  bit inflight_valid[3][NUM_BANKS];

  int free_queue[NUM_BANKS][$];
  int credit_queue[NUM_CHANNELS][$];
  int arb_start;
  int stripe_count[NUM_CHANNELS];

  // scenario hooks
  function automatic void scenario_frame(int c, output int length, output rx_err_e err,
                                         output port_mask_t dest, output bit drop,
                                         output bit conforming, output int gap);
    int count;
    int q;
    err = RX_OK;
    drop = 1'b0;
    conforming = 1'b0;
    dest = '0;
    gap = 2;
    case (scenario)
      SCEN_ALIGN, SCEN_LINE: begin
        length = ((cycle / 64) % 2 == 0) ? QUALIFY_BYTES : QUALIFY_BYTES + 5;
        q = (c == HOST_CHANNEL) ? 0 : (c / 2 + 1) % NUM_PORTS;
        dest[q] = 1'b1;
        conforming = 1'b1;
      end
      SCEN_IMBALANCE: begin
        if (c == 2 * (NUM_PORTS - 1)) begin
          length = 1500;
          dest[(NUM_PORTS==8)?5 : 2] = 1'b1;
          conforming = 1'b1;
          gap = line_gap(length);
        end else begin
          length = 2 * CELL_BYTES;
          dest[((frames_sent+c)%2==0)?3 : 1] = 1'b1;
        end
      end
      SCEN_HOLD: begin
        length = 1500;
        dest[(c/2+1)%NUM_PORTS] = 1'b1;
        gap = line_gap(length);
      end
      // short frames follow the channel's preferred first bank, so the frames kept on port 1
      // are those that start in the first or the last bank; long frames fill every bank alike
      SCEN_STRIPE: begin
        if (stripe_count[c] < STRIPE_SHORT_FRAMES) begin
          q = (c / 2 + stripe_count[c]) % NUM_BANKS;
          length = 2 * CELL_BYTES;
          dest[(q==0||q==NUM_BANKS-1)?1 : 2] = 1'b1;
          stripe_count[c]++;
        end else begin
          length = STRIPE_LONG_CELLS * CELL_BYTES;
          dest[3] = 1'b1;
          gap = line_gap(length);
        end
      end
      SCEN_HEADROOM: begin
        length = ($urandom_range(0, 1) == 0) ? QUALIFY_BYTES :
            rand_range(QUALIFY_BYTES, HEADROOM_MAX_BYTES);
        count = rand_range(1, 2);
        for (int i = 0; i < count; i++) begin
          q = rand_range(0, NUM_PORTS);
          dest[(q==NUM_PORTS)?HOST_PORT : q] = 1'b1;
        end
        gap = line_gap(length) + rand_range(0, 40);
      end
      SCEN_FLOOD: begin
        length = ($urandom_range(0, 3) == 0) ? rand_range(600, MAX_STORED) : rand_range(60, 300);
        dest   = '0;
        for (int p = 0; p < MAX_DEST; p++) begin
          if (port_present(p) && p != c / 2) begin
            dest[p] = 1'b1;
          end
        end
        gap = line_gap(length) + rand_range(0, 4);
      end
      default: begin
        count = int'($urandom_range(0, 19));
        if (count == 0) begin
          length = rand_range(1, QUALIFY_BYTES - 1);
          err = RX_RUNT;
        end else if (count == 1) begin
          length = rand_range(QUALIFY_BYTES - 4, QUALIFY_BYTES + 4);
          err = ($urandom_range(0, 1) == 0) ? RX_FCS : RX_OK;
          if (length < QUALIFY_BYTES) begin
            err = RX_CODE;
          end
        end else if (count < 12) begin
          length = rand_range(QUALIFY_BYTES, 200);
        end else begin
          length = rand_range(200, MAX_STORED);
        end
        if (err == RX_OK && $urandom_range(0, 19) == 0) begin
          err = RX_FCS;
        end
        count = rand_range(1, 3);
        for (int i = 0; i < count; i++) begin
          q = rand_range(0, NUM_PORTS);
          dest[(q==NUM_PORTS)?HOST_PORT : q] = 1'b1;
        end
        drop = $urandom_range(0, 4) == 0 || err != RX_OK;
        gap  = line_gap(length) + (($urandom_range(0, 3) == 0) ? rand_range(0, 30) : 0);
      end
    endcase
  endfunction

  function automatic bit channel_active(int c);
    case (scenario)
      SCEN_ALIGN: return (c % 2 == 0) == (cycle >= 60) || c == HOST_CHANNEL;
      SCEN_LINE: return c % 2 == 0;
      SCEN_IMBALANCE: return c % 2 == 0 && (c < 2 * (NUM_PORTS - 2) || c == 2 * (NUM_PORTS - 1));
      SCEN_FLOOD: return c % 2 == 0;
      SCEN_HOLD: return c == 0;
      SCEN_HEADROOM: return c == 0 || c == 2 || c == HOST_CHANNEL;
      SCEN_STRIPE:
      return c % 2 == 0 && c < HOST_CHANNEL &&
          (stripe_count[c] < STRIPE_SHORT_FRAMES || cycle >= STRIPE_LONG_START);
      default: return 1'b1;
    endcase
  endfunction

  // start a frame in a channel
  function automatic void start_frame(int c);
    frame_rec_t rec;
    int gap;
    scenario_frame(c, rec.length, rec.err, rec.dest, rec.drop, rec.conforming, gap);
    rec.channel = c;
    rec.cells = stored_cells(rec.length);
    rec.copies = 0;
    rec.eop_cycle = -1;
    for (int q = 0; q < MAX_DEST; q++) begin
      rec.tclass[q] = tclass_t'($urandom_range(0, NUM_CLASSES - 1));
    end
    frames[next_id] = rec;
    rx_id[c] = next_id;
    rx_offset[c] = 0;
    rx_busy[c] = 1'b1;
    rx_gap[c] = gap;
    next_id++;
    frames_sent++;
  endfunction

  function automatic int line_of(int c);
    return (c == HOST_CHANNEL) ? NUM_PORTS : c / 2;
  endfunction

  // the eop of a frame that makes a request waits until REQUEST_SPACING cycles after the line's
  // last one, as the receive gap of five bytes gives on the wire
  function automatic bit ready_to_beat(int c);
    int id;
    int remaining;
    if (!rx_busy[c]) begin
      return 1'b0;
    end
    id = rx_id[c];
    remaining = frames[id].length - rx_offset[c];
    return !(remaining <= 8 && frames[id].err != RX_RUNT && frames[id].length >= QUALIFY_BYTES &&
             cycle - line_request[line_of(c)] < REQUEST_SPACING);
  endfunction

  // pick the channel that may use a port's line this cycle: a beat that starts a new mPacket
  // needs LINE_GAP idle cycles, express goes first, and a preemptable frame yields to a waiting
  // express frame only between fragments of at least MIN_FRAGMENT_BEATS beats
  function automatic int line_driver(int p);
    int express;
    int preempt;
    bit gap_done;
    bit preempt_open;
    bit may_cut;
    express = 2 * p;
    preempt = 2 * p + 1;
    gap_done = line_idle[p] >= LINE_GAP;
    preempt_open = line_last[p] == preempt && !line_last_eop[p];
    may_cut = line_fragment[p] >= MIN_FRAGMENT_BEATS && rx_busy[preempt] &&
        frames[rx_id[preempt]].length - rx_offset[preempt] >= 8 * MIN_FRAGMENT_BEATS;
    if (preempt_open && !(rx_busy[express] && may_cut)) begin
      return ready_to_beat(preempt) ? preempt : -1;
    end
    if (rx_busy[express] && (gap_done || (line_last[p] == express && !line_last_eop[p]))) begin
      return ready_to_beat(express) ? express : -1;
    end
    if (!rx_busy[express] && (gap_done || preempt_open)) begin
      return ready_to_beat(preempt) ? preempt : -1;
    end
    return -1;
  endfunction

  // drive one beat of every busy channel that holds its line
  task automatic drive_rx();
    int driver[NUM_PORTS];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rx.valid[c] <= 1'b0;
      rx.sop[c]   <= 1'b0;
      rx.eop[c]   <= 1'b0;
      if (!rx_busy[c]) begin
        if (rx_gap[c] > 0) begin
          rx_gap[c]--;
        end else if (cycle < run_cycles && channel_active(c) && cycle >= rx_start_at[c]) begin
          start_frame(c);
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      driver[p] = line_driver(p);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (c != HOST_CHANNEL && driver[c/2] != c || c == HOST_CHANNEL && !ready_to_beat(c)) begin
        continue;
      end
      if (rx_busy[c]) begin
        int id;
        int remaining;
        logic [63:0] data;
        logic [7:0] keep;
        id = rx_id[c];
        remaining = frames[id].length - rx_offset[c];
        for (int i = 0; i < 8; i++) begin
          data[8*i+:8] = (i < remaining) ? frame_byte(id, rx_offset[c] + i) : 8'h00;
          keep[i] = i < remaining;
        end
        rx.valid[c] <= 1'b1;
        rx.data[c] <= data;
        rx.keep[c] <= keep;
        rx.sop[c] <= rx_offset[c] == 0;
        rx.eop[c] <= remaining <= 8;
        rx.status[c] <= '{err: frames[id].err, length: LEN_W'(frames[id].length)};
        if (c != HOST_CHANNEL) begin
          line_fragment[c/2] = (c % 2 == 1 && line_last[c/2] == c && rx_offset[c] != 0) ?
              line_fragment[c/2] + 1 : 1;
          line_last[c/2] = c;
          line_last_eop[c/2] = remaining <= 8;
          line_idle[c/2] = 0;
        end
        if (remaining <= 8 && frames[id].err != RX_RUNT && frames[id].length >= QUALIFY_BYTES) begin
          line_request[line_of(c)] = cycle;
        end
        if (remaining <= 8) begin
          frames[id].eop_cycle = cycle;
          rx_last_id[c] = id;
          rx_busy[c] = 1'b0;
        end else begin
          rx_offset[c] += 8;
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (driver[p] < 0 && line_idle[p] < LINE_GAP) begin
        line_idle[p]++;
      end
    end
  endtask

  // handles, one cycle after eop
  task automatic take_handles();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (wr_done.valid[c]) begin
        int id;
        int due;
        frame_t handle;
        handle = wr_done.frame[c];
        id = rx_last_id[c];
        if (!frames.exists(id) || frames[id].eop_cycle != cycle - 2) begin
          fail($sformatf("channel %0d: handle without a frame", c));
          continue;
        end
        frames[id].handle = handle;
        if (handle.nobuf) begin
          frames_nobuf++;
          if (frames[id].conforming) begin
            conforming_lost++;
            if (conforming_lost == 1) begin
              $display("  first conforming frame without buffer at cycle %0d: pool %0d of %0d",
                       cycle, pool_now, int'(cfg.pool_cells));
              for (int b = 0; b < NUM_BANKS; b++) begin
                $display("  bank %0d: %0d free cells", b, free_count_now[b]);
              end
            end
            fail($sformatf("frame %0d of a conforming stream found no buffer", id));
          end
        end else if (int'(handle.cells) != frames[id].cells) begin
          fail($sformatf("frame %0d: %0d cells, expected %0d", id, handle.cells, frames[id].cells));
        end
        // a frame under 64 bytes makes no request, so it gets no verdict
        if (frames[id].err == RX_RUNT || frames[id].length < QUALIFY_BYTES) begin
          if (handle.cells != '0) begin
            fail($sformatf("runt %0d took cells", id));
          end
          frames.delete(id);
          continue;
        end
        due = cycle - 2 + rand_range(VERDICT_MIN, VERDICT_MAX);
        if (scenario == SCEN_ALIGN || scenario == SCEN_LINE) begin
          due = cycle - 2 + VERDICT_MIN + 2;
        end
        // verdicts held far longer than the pipeline ever takes fill the pending list
        if (scenario == SCEN_HOLD) begin
          due = cycle - 2 + HOLD_VERDICT_CYCLES;
        end
        if (due <= last_due[c]) begin
          due = last_due[c] + 1;
        end
        last_due[c] = due;
        verdict_queue[c].push_back(id);
        verdict_due[c].push_back(due);
      end
    end
  endtask

  // admission model: cell k of a frame goes to bank (first bank + k) mod NUM_BANKS
  function automatic int bank_cells(int id, int b);
    int count;
    count = 0;
    for (int k = 0; k < frames[id].cells; k++) begin
      count += (cell_bank(id, k) == b) ? 1 : 0;
    end
    return count;
  endfunction

  function automatic bit banks_within_limit(int id);
    int bank_limit;
    bank_limit = BANK_CELLS - int'(dut_cfg.headroom_cells) / NUM_BANKS;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (model_bank[b] + late_bank[0][b] + late_bank[1][b] + bank_cells(id, b) > bank_limit) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic port_mask_t predict_admit(int id);
    port_mask_t result;
    int n;
    int pool;
    int total_limit;
    bit banks_ok;
    result = '0;
    n = frames[id].cells;
    pool = model_pool + late_pool[0] + late_pool[1] + n;
    total_limit = POOL_CELLS - int'(dut_cfg.headroom_cells);
    banks_ok = banks_within_limit(id);
    for (int q = 0; q < MAX_DEST; q++) begin
      int c;
      int queue_total;
      int port_total;
      bit reserved_ok;
      bit shared_ok;
      if (!frames[id].dest[q] || !port_present(q)) begin
        continue;
      end
      c = int'(frames[id].tclass[q]);
      queue_total = model_queue[q][c] + late_queue[0][q][c] + late_queue[1][q][c] + n;
      port_total = model_port[q] + late_port[0][q] + late_port[1][q] + n;
      reserved_ok = queue_total <= int'(cfg.port[q].class_min_cells[c]) && pool <= total_limit;
      shared_ok = queue_total <= int'(cfg.port[q].class_max_cells[c]) &&
          port_total <= int'(cfg.port[q].port_max_cells) && pool <= int'(cfg.pool_cells) &&
          pool <= total_limit;
      result[q] = banks_ok && (reserved_ok || shared_ok);
    end
    return result;
  endfunction

  task automatic classify();
    int best;
    int best_due;

    // answers and verdicts of the pick two cycles ago
    verdict.valid   <= 1'b0;
    admit.req_valid <= 1'b0;
    if (pick_valid[CLASSIFY_LATENCY]) begin
      int id;
      port_mask_t admitted;
      id = pick_id[CLASSIFY_LATENCY];
      admitted = '0;
      if (pick_admit[CLASSIFY_LATENCY]) begin
        if (!admit.rsp_valid) begin
          fail("no admission answer");
        end
        admitted = admit.rsp_admit;
        if (admitted != expect_admit[CLASSIFY_LATENCY]) begin
          fail($sformatf(
               "frame %0d admitted %b, expected %b", id, admitted, expect_admit[CLASSIFY_LATENCY]));
        end
        if (admitted != (frames[id].dest & port_mask_t'(present_mask()))) begin
          copies_refused++;
          if (refused_by_bank[CLASSIFY_LATENCY]) begin
            bank_refused++;
            if (bank_refused == 1) begin
              $display("  first frame refused by a bank limit at cycle %0d: pool %0d", cycle,
                       pool_now);
              for (int b = 0; b < NUM_BANKS; b++) begin
                $display("  bank %0d: %0d cells in the pool, %0d free", b, bank_now[b],
                         free_count_now[b]);
              end
            end
          end
          if (frames[id].conforming) begin
            conforming_lost++;
            fail($sformatf("frame %0d of a conforming stream refused by admission", id));
          end
        end
      end else if (admit.rsp_valid) begin
        fail("admission answer without a request");
      end
      if (scenario == SCEN_HEADROOM && pick_admit[CLASSIFY_LATENCY]) begin
        step_requests[pick_step[CLASSIFY_LATENCY]]++;
        step_admitted[pick_step[CLASSIFY_LATENCY]] += (admitted != '0) ? 1 : 0;
      end
      frames[id].copies = $countones(admitted);
      if (cycle - frames[id].eop_cycle > VERDICT_LIMIT) begin
        late_verdicts++;
      end
      frames[id].copies_left = frames[id].copies;
      verdict.valid <= 1'b1;
      verdict.result <= '{
          channel: CHANNEL_W'(frames[id].channel),
          enqueue: admitted != '0,
          copies: 4'($countones(admitted)),
          reason: (admitted != '0) ? DROP_NONE : DROP_ADMISSION
      };
      if (admitted != '0) begin
        frames_enqueued++;
        for (int q = 0; q < MAX_DEST; q++) begin
          if (admitted[q]) begin
            egress_queue[q].push_back(id);
          end
        end
      end else begin
        frames_dropped++;
        frames.delete(id);
      end
    end
    for (int s = CLASSIFY_LATENCY; s > 0; s--) begin
      pick_valid[s] = pick_valid[s-1];
      pick_id[s] = pick_id[s-1];
      pick_admit[s] = pick_admit[s-1];
      expect_admit[s] = expect_admit[s-1];
      refused_by_bank[s] = refused_by_bank[s-1];
      pick_step[s] = pick_step[s-1];
    end

    // predict the pick of the last cycle, whose answer uses this cycle's descriptors
    if (pick_valid[1] && pick_admit[1]) begin
      int id;
      port_mask_t expected;
      id = pick_id[1];
      expected = predict_admit(id) & desc_next;
      expect_admit[1] = expected;
      refused_by_bank[1] = !banks_within_limit(id);
      pick_step[1] = headroom_index;
      for (int q = 0; q < MAX_DEST; q++) begin
        if (expected[q]) begin
          model_queue[q][frames[id].tclass[q]] += frames[id].cells;
          model_port[q] += frames[id].cells;
        end
      end
      if (expected != '0) begin
        model_pool += frames[id].cells;
        for (int b = 0; b < NUM_BANKS; b++) begin
          model_bank[b] += bank_cells(id, b);
        end
      end
    end

    // pick the oldest due request
    best = -1;
    best_due = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (verdict_due[c].size() != 0 && verdict_due[c][0] <= cycle &&
          (best < 0 || verdict_due[c][0] < best_due)) begin
        best = c;
        best_due = verdict_due[c][0];
      end
    end
    pick_valid[0] = best >= 0;
    pick_admit[0] = 1'b0;
    if (best >= 0) begin
      int id;
      id = verdict_queue[best].pop_front();
      void'(verdict_due[best].pop_front());
      pick_id[0] = id;
      if (!frames[id].handle.nobuf && !frames[id].drop && frames[id].cells != 0 &&
          frames[id].dest != '0) begin
        pick_admit[0] = 1'b1;
        admit.req_valid <= 1'b1;
        admit.req_dest  <= frames[id].dest;
        for (int q = 0; q < MAX_DEST; q++) begin
          admit.req_class[q] <= frames[id].tclass[q];
        end
        admit.req_cells <= FRAME_CELLS_W'(frames[id].cells);
        admit.req_first_bank <= frames[id].handle.first_bank;
      end
    end
  endtask

  function automatic int present_mask();
    int mask;
    mask = 0;
    for (int q = 0; q < MAX_DEST; q++) begin
      if (port_present(q)) begin
        mask |= 1 << q;
      end
    end
    return mask;
  endfunction

  // egress readers
  function automatic int cell_bank(int id, int k);
    return (int'(frames[id].handle.first_bank) + k) % NUM_BANKS;
  endfunction

  task automatic claim_cell(int id, int k, int index);
    int b;
    b = cell_bank(id, k);
    if (owner[b][index] != -1 && owner[b][index] != id) begin
      fail($sformatf(
           "frame %0d cell %0d (bank %0d index %0d) also held by frame %0d",
           id,
           k,
           b,
           index,
           owner[b][index]
           ));
    end
    owner[b][index] = id;
  endtask

  task automatic take_responses();
    int credit_word;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (inflight_valid[2][b] != bank_rd.rsp_valid[b]) begin
        fail($sformatf(
             "bank %0d: answer valid %0b, expected %0b",
             b,
             bank_rd.rsp_valid[b],
             inflight_valid[2][b]
             ));
      end
      if (inflight_valid[2][b]) begin
        int q;
        int k;
        int id;
        int index;
        int bytes;
        q = inflight_port[2][b];
        k = inflight_k[2][b];
        id = reader_id[q];
        index = (k < NUM_BANKS) ? int'(frames[id].handle.first_cell[b]) : reader_link[q][k-NUM_BANKS];
        bytes = frames[id].length - k * CELL_BYTES;
        for (int i = 0; i < CELL_BYTES && i < bytes; i++) begin
          if (bank_rd.rsp_data[b][8*i+:8] != frame_byte(id, k * CELL_BYTES + i)) begin
            fail($sformatf(
                 "frame %0d cell %0d byte %0d: %02x, expected %02x",
                 id,
                 k,
                 i,
                 bank_rd.rsp_data[b][8*i+:8],
                 frame_byte(
                     id, k * CELL_BYTES + i
                 )
                 ));
            break;
          end
        end
        if (k + NUM_BANKS < frames[id].cells) begin
          reader_link[q][k] = int'(bank_rd.rsp_link[b]);
          reader_link_known[q][k] = 1'b1;
          claim_cell(id, k + NUM_BANKS, reader_link[q][k]);
        end
        copies_read += (k == frames[id].cells - 1) ? 1 : 0;
        read_count[id*64+k] = read_count.exists(id * 64 + k) ? read_count[id*64+k] + 1 : 1;
        if (read_count[id*64+k] == frames[id].copies) begin
          read_count.delete(id * 64 + k);
          owner[b][index] = -1;
          free_queue[b].push_back(index);
        end
        reader_done[q]++;
        if (reader_done[q] == frames[id].cells) begin
          credit_word = (q << 16) | (int'(frames[id].tclass[q]) << 8) | frames[id].cells;
          credit_queue[reader_of_port(q)].push_back(credit_word);
          reader_busy[q] = 1'b0;
          frames[id].copies_left--;
          if (frames[id].copies_left == 0) begin
            frames.delete(id);
          end
        end
      end
    end
  endtask

  task automatic issue_reads();
    bit bank_used[NUM_BANKS];
    for (int s = 2; s > 0; s--) begin
      inflight_valid[s] = inflight_valid[s-1];
      inflight_port[s] = inflight_port[s-1];
      inflight_k[s] = inflight_k[s-1];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_used[b] = 1'b0;
      inflight_valid[0][b] = 1'b0;
      bank_rd.req_valid[b] <= 1'b0;
    end
    arb_start = (arb_start + 1) % MAX_DEST;
    for (int i = 0; i < MAX_DEST; i++) begin
      int q;
      q = (arb_start + i) % MAX_DEST;
      if (!port_present(q) || port_blocked[q]) begin
        continue;
      end
      if (reader_pace[q] > 0) begin
        reader_pace[q]--;
        continue;
      end
      if (!reader_busy[q] && egress_queue[q].size() != 0) begin
        int id;
        id = egress_queue[q].pop_front();
        reader_id[q] = id;
        reader_busy[q] = 1'b1;
        reader_issued[q] = 0;
        reader_done[q] = 0;
        for (int k = 0; k < 64; k++) begin
          reader_link_known[q][k] = 1'b0;
        end
        for (int k = 0; k < NUM_BANKS && k < frames[id].cells; k++) begin
          claim_cell(id, k, int'(frames[id].handle.first_cell[cell_bank(id, k)]));
        end
      end
      if (reader_busy[q] && reader_issued[q] < frames[reader_id[q]].cells) begin
        int id;
        int k;
        int b;
        int index;
        id = reader_id[q];
        k  = reader_issued[q];
        b  = cell_bank(id, k);
        if (bank_used[b] || (k >= NUM_BANKS && !reader_link_known[q][k-NUM_BANKS])) begin
          continue;
        end
        index = (k < NUM_BANKS) ? int'(frames[id].handle.first_cell[b]) : reader_link[q][k-NUM_BANKS];
        bank_used[b] = 1'b1;
        bank_rd.req_valid[b] <= 1'b1;
        bank_rd.req_cell[b]  <= cell_t'(index);
        inflight_valid[0][b] = 1'b1;
        inflight_port[0][b] = q;
        inflight_k[0][b] = k;
        reader_issued[q]++;
        if ((scenario == SCEN_RANDOM || scenario == SCEN_FLOOD) && cycle < run_cycles) begin
          reader_pace[q] = int'($urandom_range(0, 3));
        end
      end
    end
  endtask

  // frees and credits, with their admission model updates
  task automatic drive_frees_credits();
    for (int q = 0; q < MAX_DEST; q++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        late_queue[1][q][c] = late_queue[0][q][c];
        late_queue[0][q][c] = 0;
      end
      late_port[1][q] = late_port[0][q];
      late_port[0][q] = 0;
    end
    late_pool[1] = late_pool[0];
    late_pool[0] = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      late_bank[1][b] = late_bank[0][b];
      late_bank[0][b] = 0;
    end

    hold_seen[2] = hold_seen[1];
    hold_seen[1] = hold_seen[0];
    hold_seen[0] = bank_rd.hold[NUM_BANKS-1:0];
    for (int b = 0; b < NUM_BANKS; b++) begin
      free.valid[b] <= 1'b0;
      if (free_queue[b].size() != 0 && !hold_seen[2][b] &&
          (full_rate_frees || $urandom_range(0, 7) != 0)) begin
        free.valid[b] <= 1'b1;
        free.cell_index[b] <= cell_t'(free_queue[b][0]);
        void'(free_queue[b].pop_front());
        model_pool--;
        late_pool[0]++;
        model_bank[b]--;
        late_bank[0][b]++;
      end
    end
    for (int r = 0; r < NUM_CHANNELS; r++) begin
      credit.valid[r] <= 1'b0;
      if (credit_queue[r].size() != 0) begin
        int word;
        int q;
        int c;
        int n;
        word = credit_queue[r].pop_front();
        q = word >> 16;
        c = (word >> 8) & 32'hff;
        n = word & 32'hff;
        credit.valid[r]  <= 1'b1;
        credit.port[r]   <= PORT_W'(q);
        credit.tclass[r] <= CLASS_W'(c);
        credit.cells[r]  <= FRAME_CELLS_W'(n);
        model_queue[q][c] -= n;
        model_port[q] -= n;
        late_queue[0][q][c] += n;
        late_port[0][q] += n;
      end
    end
  endtask

  // bank balance and write wait
  task automatic watch_banks();
    int low;
    int high;
    low  = BANK_CELLS;
    high = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      low  = (free_count_now[b] < low) ? free_count_now[b] : low;
      high = (free_count_now[b] > high) ? free_count_now[b] : high;
    end
    if (high - low > max_imbalance) begin
      max_imbalance = high - low;
    end
    for (int l = 0; l <= NUM_PORTS; l++) begin
      if (wait_now[l] > max_write_wait) begin
        max_write_wait = wait_now[l];
      end
    end
  endtask

  // scenario controls over time
  task automatic steer();
    case (scenario)
      SCEN_IMBALANCE: begin
        port_blocked[3] = cycle < run_cycles;
      end
      SCEN_STRIPE: begin
        port_blocked[1] = cycle < run_cycles;
        port_blocked[2] = cycle < STRIPE_RELEASE;
        port_blocked[3] = cycle < run_cycles;
      end
      SCEN_FLOOD: begin
        port_blocked[1] = cycle < run_cycles / 2;
        port_blocked[HOST_PORT] = cycle < run_cycles * 3 / 4;
        desc_next[2] = !(cycle > run_cycles / 4 && cycle < run_cycles / 2);
        desc_next[0] = !(cycle > run_cycles / 8 && cycle < run_cycles / 4);
      end
      SCEN_HEADROOM: begin
        if (cycle % HEADROOM_STEP_CYCLES == 0 && cycle / HEADROOM_STEP_CYCLES < HEADROOM_STEPS) begin
          headroom_index <= cycle / HEADROOM_STEP_CYCLES;
          headroom_step  <= CELL_COUNT_W'(headroom_of_step(cycle / HEADROOM_STEP_CYCLES));
        end
      end
      SCEN_RANDOM: begin
        if (cycle % 4000 == 0) begin
          for (int q = 0; q < MAX_DEST; q++) begin
            port_blocked[q] = $urandom_range(0, 3) == 0 && cycle < run_cycles;
          end
        end
        if (cycle % 1000 == 0) begin
          for (int q = 0; q < MAX_DEST; q++) begin
            desc_next[q] = $urandom_range(0, 7) != 0 || cycle >= run_cycles;
          end
        end
      end
      default: begin
      end
    endcase
    desc_avail <= desc_next;
  endtask

  // cell figures of the scenarios, given for the full pool
  function automatic int pool_share(int cells);
    return cells / POOL_RATIO;
  endfunction

  // configuration of each scenario
  task automatic configure();
    cfg = '0;
    cfg.pool_cells = CELL_COUNT_W'(pool_share(61440));
    cfg.headroom_cells = CELL_COUNT_W'(pool_share(4096));
    headroom_index <= 0;
    headroom_step  <= CELL_COUNT_W'(headroom_of_step(0));
    for (int q = 0; q < MAX_DEST; q++) begin
      cfg.port[q].port_max_cells = CELL_COUNT_W'(TOTAL_CELLS);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cfg.port[q].class_min_cells[c] = '0;
        cfg.port[q].class_max_cells[c] = CELL_COUNT_W'(TOTAL_CELLS);
      end
    end
    case (scenario)
      SCEN_IMBALANCE: begin
        cfg.port[3].port_max_cells = CELL_COUNT_W'(pool_share(30000));
      end
      SCEN_FLOOD: begin
        cfg.pool_cells = CELL_COUNT_W'(pool_share(12000));
        cfg.port[1].port_max_cells = CELL_COUNT_W'(pool_share(3000));
        cfg.port[HOST_PORT].port_max_cells = CELL_COUNT_W'(pool_share(5000));
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cfg.port[1].class_min_cells[c] = CELL_COUNT_W'(pool_share(100));
          cfg.port[1].class_max_cells[c] = CELL_COUNT_W'(pool_share(500 + 100 * c));
          cfg.port[3].class_max_cells[c] = CELL_COUNT_W'(pool_share(2000));
        end
      end
      SCEN_RANDOM: begin
        cfg.pool_cells = CELL_COUNT_W'(pool_share(20000));
        // the bank limits bind before the pool, whose headroom is not a multiple of the bank count
        if (tight_banks) begin
          cfg.pool_cells = CELL_COUNT_W'(pool_share(61440));
          cfg.headroom_cells = CELL_COUNT_W'(TIGHT_HEADROOM);
        end
        cfg.port[2].port_max_cells = CELL_COUNT_W'(pool_share(1500));
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cfg.port[2].class_min_cells[c] = CELL_COUNT_W'(pool_share(64));
          cfg.port[2].class_max_cells[c] = CELL_COUNT_W'(pool_share(400));
        end
      end
      default: begin
      end
    endcase
  endtask

  // reset, in the middle of the run too
  task automatic clear_model();
    frames.delete();
    read_count.delete();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rx_busy[c] = 1'b0;
      rx_gap[c] = 0;
      rx_start_at[c] = 0;
      verdict_queue[c].delete();
      verdict_due[c].delete();
      last_due[c] = 0;
      credit_queue[c].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      line_last[p] = -1;
      line_last_eop[p] = 1'b1;
      line_idle[p] = LINE_GAP;
      line_fragment[p] = 0;
    end
    for (int l = 0; l <= NUM_PORTS; l++) begin
      line_request[l] = -REQUEST_SPACING;
    end
    for (int s = 0; s <= CLASSIFY_LATENCY; s++) begin
      pick_valid[s] = 1'b0;
    end
    for (int q = 0; q < MAX_DEST; q++) begin
      egress_queue[q].delete();
      reader_busy[q]  = 1'b0;
      reader_pace[q]  = 0;
      model_port[q]   = 0;
      late_port[0][q] = 0;
      late_port[1][q] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        model_queue[q][c]   = 0;
        late_queue[0][q][c] = 0;
        late_queue[1][q][c] = 0;
      end
    end
    model_pool   = 0;
    late_pool[0] = 0;
    late_pool[1] = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      model_bank[b]   = 0;
      late_bank[0][b] = 0;
      late_bank[1][b] = 0;
    end
    for (int s = 0; s < 3; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        inflight_valid[s][b] = 1'b0;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_queue[b].delete();
      for (int i = 0; i < BANK_CELLS; i++) begin
        owner[b][i] = -1;
      end
    end
  endtask

  task automatic idle_inputs();
    rx.valid <= '0;
    rx.sop <= '0;
    rx.eop <= '0;
    rx.data <= '0;
    rx.keep <= '0;
    rx.status <= '0;
    rx.ts <= '0;
    rx.host <= '0;
    verdict.valid <= 1'b0;
    verdict.result <= '0;
    admit.req_valid <= 1'b0;
    admit.req_dest <= '0;
    admit.req_class <= '0;
    admit.req_cells <= '0;
    admit.req_first_bank <= '0;
    bank_rd.req_valid <= '0;
    bank_rd.req_cell <= '0;
    free.valid <= '0;
    free.cell_index <= '0;
    credit.valid <= '0;
    credit.port <= '0;
    credit.tclass <= '0;
    credit.cells <= '0;
    desc_avail <= '1;
    desc_next = '1;
  endtask

  // end-of-run checks: every cell back in a free list or a spare, every count at zero
  task automatic final_checks();
    int total;
    total = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      total += free_count_now[b];
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        total += spare_now[c][b];
      end
    end
    if (total != POOL_CELLS) begin
      fail($sformatf("%0d cells in free lists and spares, expected %0d", total, POOL_CELLS));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (pending_now[c] != 0) begin
        fail($sformatf("channel %0d: %0d cells still pending", c, pending_now[c]));
      end
    end
    if (pool_now != 0) begin
      fail($sformatf("pool count %0d after drain", pool_now));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_now[b] != 0) begin
        fail($sformatf("bank %0d count %0d after drain", b, bank_now[b]));
      end
    end
    for (int q = 0; q < MAX_DEST; q++) begin
      if (port_now[q] != 0) begin
        fail($sformatf("port %0d count %0d after drain", q, port_now[q]));
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (queue_now[q][c] != 0) begin
          fail($sformatf("queue %0d.%0d count %0d after drain", q, c, queue_now[q][c]));
        end
      end
      if (egress_queue[q].size() != 0 || reader_busy[q]) begin
        fail($sformatf("port %0d still has frames", q));
      end
    end
    if (frames.num() != 0) begin
      fail($sformatf("%0d frames never resolved", frames.num()));
    end
  endtask

  // cycle watchdog, per scenario
  int watchdog_cycles;
  int failed_scenarios;

  task automatic clear_stats();
    errors = 0;
    frames_sent = 0;
    frames_nobuf = 0;
    frames_enqueued = 0;
    frames_dropped = 0;
    copies_refused = 0;
    bank_refused = 0;
    copies_read = 0;
    conforming_lost = 0;
    max_imbalance = 0;
    max_write_wait = 0;
    late_verdicts = 0;
    for (int q = 0; q < MAX_DEST; q++) begin
      port_blocked[q] = 1'b0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      stripe_count[c] = 0;
    end
    for (int step = 0; step < HEADROOM_STEPS; step++) begin
      step_requests[step] = 0;
      step_admitted[step] = 0;
    end
  endtask

  function automatic int longest_return_wait();
    int longest = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_return_wait[b] > longest) begin
        longest = bank_return_wait[b];
      end
    end
    return longest;
  endfunction

  // every step made requests; the steps past the buffer admitted none, the others some
  task automatic check_headroom_steps();
    for (int step = 0; step < HEADROOM_STEPS; step++) begin
      int headroom;
      headroom = headroom_of_step(step);
      $display("  HEADROOM_CELLS %0d: %0d requests, %0d admitted", headroom, step_requests[step],
               step_admitted[step]);
      if (step_requests[step] == 0) begin
        fail($sformatf("no request with HEADROOM_CELLS %0d", headroom));
      end else if (step_refuses_all(step) && step_admitted[step] != 0) begin
        fail($sformatf("%0d admitted with HEADROOM_CELLS %0d", step_admitted[step], headroom));
      end else if (!step_refuses_all(step) && step_admitted[step] == 0) begin
        fail($sformatf("no frame admitted with HEADROOM_CELLS %0d", headroom));
      end
    end
  endtask

  task automatic run_scenario(string name, int cycles);
    case (name)
      "align": scenario = SCEN_ALIGN;
      "line": scenario = SCEN_LINE;
      "imbalance": scenario = SCEN_IMBALANCE;
      "flood": scenario = SCEN_FLOOD;
      "hold": scenario = SCEN_HOLD;
      "stripe": scenario = SCEN_STRIPE;
      "headroom": scenario = SCEN_HEADROOM;
      default: scenario = SCEN_RANDOM;
    endcase
    full_rate_frees = name == "frees";
    tight_banks = name == "banks";
    hold_seen = '{default: '0};
    run_cycles = cycles;
    drain_cycles = (scenario == SCEN_IMBALANCE || scenario == SCEN_FLOOD) ? 80000 : 20000;
    if (scenario == SCEN_STRIPE) begin
      drain_cycles = 150000;
    end
    reset_cycle = (scenario == SCEN_RANDOM) ? run_cycles * 2 / 5 : -1;
    watchdog_cycles = run_cycles + drain_cycles + 1000;
    clear_stats();
    configure();
    clear_model();
    idle_inputs();
    rst_n <= 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!clear_done) begin
      @(posedge clk);
    end
    if (scenario == SCEN_ALIGN || scenario == SCEN_LINE) begin
      // every channel starts together, so every eop falls in one cycle
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        rx_start_at[c] = 4;
      end
    end
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > watchdog_cycles) begin
        $display("ERROR watchdog: %s did not drain after %0d cycles (%0d frames left)", name,
                 watchdog_cycles, frames.num());
        for (int q = 0; q < MAX_DEST; q++) begin
          $display("  port %0d: %0d queued, reader busy %0b on frame %0d at %0d of %0d cells", q,
                   egress_queue[q].size(), reader_busy[q], reader_id[q], reader_done[q],
                   reader_busy[q] ? frames[reader_id[q]].cells : 0);
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (verdict_queue[c].size() != 0) begin
            $display("  channel %0d: %0d frames without a verdict", c, verdict_queue[c].size());
          end
        end
        $fatal(1, "watchdog");
      end
      if (cycle == reset_cycle) begin
        rst_n <= 1'b0;
        idle_inputs();
        clear_model();
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        cycle += 6;
        while (!clear_done) begin
          @(posedge clk);
          cycle++;
        end
        continue;
      end
      steer();
      take_handles();
      take_responses();
      classify();
      issue_reads();
      drive_frees_credits();
      drive_rx();
      watch_banks();
      if (cycle > run_cycles + 100 && frames.num() == 0) begin
        bit idle;
        idle = 1'b1;
        for (int b = 0; b < NUM_BANKS; b++) begin
          idle &= free_queue[b].size() == 0;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          idle &= credit_queue[c].size() == 0 && !rx_busy[c];
        end
        if (idle) begin
          @(posedge clk);
          idle_inputs();
          repeat (200) @(posedge clk);
          break;
        end
      end
    end
    final_checks();
    if (scenario == SCEN_HOLD && frames_nobuf == 0) begin
      fail("the pending list never filled while verdicts were held");
    end
    // the long frames meet the bank limit in admission, never an empty bank
    if (scenario == SCEN_STRIPE && frames_nobuf != 0) begin
      fail($sformatf("%0d frames found no buffer", frames_nobuf));
    end
    if ((scenario == SCEN_STRIPE || tight_banks) && bank_refused == 0) begin
      fail("no frame was refused by a bank limit");
    end
    if (scenario == SCEN_HEADROOM) begin
      check_headroom_steps();
    end
    $display("scenario %s, %0d ports: %0d frames, %0d no buffer, %0d enqueued, %0d dropped,", name,
             NUM_PORTS, frames_sent, frames_nobuf, frames_enqueued, frames_dropped);
    $display("  %0d frames with refused copies (%0d by a bank limit), %0d copies read,",
             copies_refused, bank_refused, copies_read);
    $display("  largest bank imbalance %0d cells", max_imbalance);
    $display("  longest wait for a bank slot %0d cycles, %0d verdicts later than %0d cycles after eop",
             max_write_wait, late_verdicts, VERDICT_LIMIT);
    $display("  longest return wait behind frees %0d cycles", longest_return_wait());
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", name, errors);
      failed_scenarios++;
    end else begin
      $display("PASS %s", name);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int run_cycles;
    string only;
    failed_scenarios = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("run_cycles=%d", run_cycles)) begin
      run_cycles = 20000;
    end
    if ($test$plusargs("stripe")) begin
      run_scenario("stripe", STRIPE_RUN);
    end else if ($value$plusargs("scenario=%s", only)) begin
      run_scenario(only, run_cycles);
    end else begin
      run_scenario("random", run_cycles);
      run_scenario("align", run_cycles);
      run_scenario("line", run_cycles);
      run_scenario("imbalance", 3 * run_cycles);
      run_scenario("flood", 2 * run_cycles);
      run_scenario("hold", run_cycles);
      run_scenario("frees", run_cycles);
      run_scenario("banks", run_cycles);
      run_scenario("headroom", HEADROOM_STEPS * HEADROOM_STEP_CYCLES);
    end
    if (failed_scenarios != 0) begin
      $fatal(1, "FAIL: %0d scenarios", failed_scenarios);
    end
    $display("PASS");
    $finish;
  end

endmodule
