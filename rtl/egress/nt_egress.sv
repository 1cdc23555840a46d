module nt_egress
  import nt_pkg::*;
  import nt_sched_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int GCL_DEPTH = 64,
    parameter int POOL_CELLS = TOTAL_CELLS,
    parameter int DESC_COUNT = DESC_PER_PORT,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_done,
    input  cfg_t                                  cfg,
           nt_time_if.sink                        time_in,
           nt_enq_if.sink                         enq,
    output port_mask_t                            desc_avail,
           nt_bank_rd_if.client                   bank_rd,
           nt_free_if.source                      free,
           nt_credit_if.source                    credit,
           nt_stream_bus_if.source                tx,
    input  port_mask_t                            link_fault,
    input  nt_mm_pkg::preempt_state_t [MAX_PORTS-1:0] preempt_state,
           nt_reg_bus_if.device                   sched_bus,
           nt_reg_bus_if.device                   edit_bus,
    output logic                   [MAX_PORTS-1:0] hold_request,
    output logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] irq_event,
    output port_cnt_ev_t           [MAX_DEST-1:0] cnt_ev,
    output logic                                  clear_done
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int CELLS_PER_BANK = POOL_CELLS / NUM_BANKS;
  localparam int DESC_INDEX_W = $clog2(DESC_COUNT);
  localparam int KEY_W = 8;
  localparam int READ_COUNT_W = 4;

  // A port counts as idle this many cycles after its last frame ended, more than any urgent bank
  // read can wait (unit description, bank read arbitration).
  localparam int IDLE_CYCLES = 16;
  localparam int IDLE_W = $clog2(IDLE_CYCLES + 1);

  localparam int GCL_INDEX_W = $clog2(GCL_DEPTH);
  localparam int NB_W = (NUM_BANKS <= 2) ? 1 : $clog2(NUM_BANKS);

  // the read counts take the low bits of a cell index and the free lists wrap their RAM pointers,
  // so both sizes are powers of two
  if (POOL_CELLS < 4096 || POOL_CELLS > TOTAL_CELLS || (POOL_CELLS & (POOL_CELLS - 1)) != 0)
  begin : g_bad_pool
    $error("POOL_CELLS must be a power of two in 4096 to TOTAL_CELLS");
  end

  if (DESC_COUNT < 8 || DESC_COUNT > DESC_PER_PORT || (DESC_COUNT & (DESC_COUNT - 1)) != 0)
  begin : g_bad_desc_count
    $error("DESC_COUNT must be a power of two in 8 to DESC_PER_PORT");
  end

  // the egress block reads only the per-port transmit fields
  logic unused_cfg;

  assign unused_cfg = ^{cfg.fdb_learn_enable, cfg.aging_period, cfg.aging_enable, cfg.pool_cells,
                        cfg.headroom_cells};

  // scheduler registers
  gate_admin_t [NUM_PORTS-1:0]                             gate_admin;
  cbs_cfg_t    [NUM_PORTS-1:0][NUM_CLASSES-1:0]            cbs_cfg;
  logic        [NUM_PORTS-1:0]                             config_change;
  logic        [NUM_PORTS-1:0]                             gcl_write;
  logic        [GCL_INDEX_W-1:0]                           gcl_index      [NUM_PORTS];
  gate_entry_t                                             gcl_entry;
  logic        [NUM_PORTS-1:0]                             window_load;
  logic        [GCL_INDEX_W-1:0]                           window_index   [NUM_PORTS];
  gate_entry_t [NUM_PORTS-1:0]                             admin_entry;
  logic                                                    gate_error;
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]            gate_open;
  logic        [NUM_PORTS-1:0]                             gate_hold;
  logic        [NUM_PORTS-1:0]                             gate_swap;
  logic        [NUM_PORTS-1:0]                             gate_pending;
  logic        [NUM_PORTS-1:0]                             gate_running;
  logic        [GCL_INDEX_W-1:0]                           gate_index     [NUM_PORTS];
  logic        [NUM_PORTS-1:0][INTERVAL_W-1:0]             gate_cycle_time;
  logic signed [NUM_PORTS-1:0][NUM_CLASSES-1:0][31:0]      credit_bits;
  logic        [MAX_DEST-1:0]                              tx_overrun;

  nt_sched_regs #(
      .NUM_PORTS(NUM_PORTS),
      .GCL_DEPTH(GCL_DEPTH)
  ) u_sched_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .bus            (sched_bus),
      .admin          (gate_admin),
      .cbs            (cbs_cfg),
      .config_change  (config_change),
      .gcl_write      (gcl_write),
      .gcl_index      (gcl_index),
      .gcl_entry      (gcl_entry),
      .window_load    (window_load),
      .window_index   (window_index),
      .admin_entry    (admin_entry),
      .error_event    (gate_error),
      .gate_open      (gate_open),
      .admin_pending  (gate_pending),
      .running        (gate_running),
      .hold           (gate_hold),
      .oper_index     (gate_index),
      .oper_cycle_time(gate_cycle_time),
      .credit         (credit_bits)
  );

  remark_cfg_t [MAX_DEST-1:0] remark;

  nt_egress_remark_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_edit_regs (
      .clk   (clk),
      .rst_n (rst_n),
      .bus   (edit_bus),
      .remark(remark)
  );

  always_comb begin
    hold_request = '0;
    hold_request[NUM_PORTS-1:0] = gate_hold;
    irq_event = '0;
    irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_SWAP] = |gate_swap;
    irq_event[nt_regs_pkg::IRQ_EGRESS_GATE_ERROR] = gate_error;
  end

  // per-channel reader signals
  logic    [NUM_CHANNELS-1:0]                              channel_in_frame;
  logic    [   NUM_PORTS:0]                                line_idle;
  logic    [NUM_CHANNELS-1:0]                              read_counts;
  logic    [NUM_CHANNELS-1:0]                              defer_valid;
  cell_t   [NUM_CHANNELS-1:0]                              defer_cell;
  logic    [NUM_CHANNELS-1:0][        NB_W-1:0]            defer_bank;
  logic    [NUM_CHANNELS-1:0][             3:0]            defer_copies;
  logic    [NUM_CHANNELS-1:0]                              defer_take;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_req_valid;
  cell_t   [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_req_cell;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0][KEY_W-1:0] reader_req_key;
  logic    [NUM_CHANNELS-1:0][             3:0]            reader_req_copies;
  logic    [NUM_CHANNELS-1:0]                              reader_discard;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_grant;
  logic    [NUM_CHANNELS-1:0][   NUM_BANKS-1:0]            reader_rsp_hit;

  // per-bank arbiter signals
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_req_valid;
  cell_t   [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_req_cell;
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0][KEY_W-1:0] bank_req_key;
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_grant;
  logic    [   NUM_BANKS-1:0][NUM_CHANNELS-1:0]            bank_rsp_hit;
  logic    [   NUM_BANKS-1:0]                              bank_clear_done;
  logic                                                    count_clear_done;
  logic    [    MAX_DEST-1:0]                              admin_clearing;
  logic    [   NUM_BANKS-1:0]                              bank_valid;
  cell_t   [   NUM_BANKS-1:0]                              bank_cell;
  logic    [   NUM_BANKS-1:0]                              free_valid;
  cell_t   [   NUM_BANKS-1:0]                              free_cell;

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_transpose
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_link
      assign bank_req_valid[b][r] = reader_req_valid[r][b];
      assign bank_req_cell[b][r]  = reader_req_cell[r][b];
      assign bank_req_key[b][r]   = reader_req_key[r][b];
      assign reader_grant[r][b]   = bank_grant[b][r];
      assign reader_rsp_hit[r][b] = bank_rsp_hit[b][r];
    end
  end

  // links between the destinations and their channels
  logic [MAX_DEST-1:0] drop_link;

  nt_egress_channel_if #(
      .DESC_INDEX_W(DESC_INDEX_W)
  ) channel_link[NUM_CHANNELS] ();

  // queues and schedulers
  for (genvar q = 0; q < MAX_DEST; q++) begin : g_dest
    if (q < NUM_PORTS || q == HOST_PORT) begin : g_used
      // the host's one reader takes both places
      localparam int FIRST = (q == HOST_PORT) ? HOST_CHANNEL : 2 * q;
      localparam int SECOND = (q == HOST_PORT) ? HOST_CHANNEL : 2 * q + 1;

      nt_egress_gate_if #(
          .INDEX_W(GCL_INDEX_W)
      ) gate ();

      nt_mm_pkg::preempt_state_t dest_preempt;

      if (q == HOST_PORT) begin : g_host
        assign admin_clearing[q] = 1'b0;
        assign dest_preempt = '0;
      end else begin : g_port
        assign dest_preempt = preempt_state[q];
        assign gate.admin = gate_admin[q];
        assign gate.cbs = cbs_cfg[q];
        assign gate.config_change = config_change[q];
        assign gate.gcl_write = gcl_write[q];
        assign gate.gcl_index = gcl_index[q];
        assign gate.gcl_entry = gcl_entry;
        assign gate.window_load = window_load[q];
        assign gate.window_index = window_index[q];

        assign admin_entry[q] = gate.admin_entry;
        assign gate_open[q] = gate.open;
        assign gate_hold[q] = gate.hold;
        assign gate_swap[q] = gate.swap;
        assign gate_pending[q] = gate.admin_pending;
        assign gate_running[q] = gate.running;
        assign gate_index[q] = gate.oper_index;
        assign gate_cycle_time[q] = gate.oper_cycle_time;
        assign credit_bits[q] = gate.credit;
        assign admin_clearing[q] = gate.admin_clearing;
      end

      nt_egress_dest #(
          .DEST      (q),
          .GCL_DEPTH (GCL_DEPTH),
          .DESC_COUNT(DESC_COUNT)
      ) u_dest (
          .clk                (clk),
          .rst_n              (rst_n),
          .tx_enable          (cfg.port[q].tx_enable),
          .preemptable_classes(cfg.port[q].preemptable_classes),
          .link_fault         (link_fault[q]),
          .preempt_state      (dest_preempt),
          .time_in            (time_in),
          .enq                (enq),
          .desc_avail         (desc_avail[q]),
          .gate               (gate.gates),
          .express            (channel_link[FIRST].dest),
          .preemptable        (channel_link[SECOND].dest),
          .drop_link          (drop_link[q]),
          .tx_overrun         (tx_overrun[q])
      );
    end else begin : g_absent
      logic unused_link_fault;

      assign unused_link_fault = ^{link_fault[q], preempt_state[q]};
      assign desc_avail[q] = 1'b0;
      assign drop_link[q] = 1'b0;
      assign tx_overrun[q] = 1'b0;
      assign admin_clearing[q] = 1'b0;
    end
  end

  // readers and editors
  logic     [NUM_CHANNELS-1:0]                    credit_valid;
  logic     [NUM_CHANNELS-1:0][       PORT_W-1:0] credit_port;
  tclass_t  [NUM_CHANNELS-1:0]                    credit_class;
  logic     [NUM_CHANNELS-1:0][FRAME_CELLS_W-1:0] credit_cells;
  logic     [NUM_CHANNELS-1:0]                    tx_valid;
  logic     [NUM_CHANNELS-1:0][             63:0] tx_data;
  logic     [NUM_CHANNELS-1:0][              7:0] tx_keep;
  logic     [NUM_CHANNELS-1:0]                    tx_sop;
  logic     [NUM_CHANNELS-1:0]                    tx_eop;
  logic     [NUM_CHANNELS-1:0]                    tx_err;
  tx_meta_t [NUM_CHANNELS-1:0]                    tx_meta;
  logic     [NUM_CHANNELS-1:0]                    mac_start_ok;

  nt_stream_if tx_channel[NUM_CHANNELS] ();

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_channel
    localparam int DEST = (r == HOST_CHANNEL) ? HOST_PORT : r / 2;
    localparam int LINE = (r == HOST_CHANNEL) ? NUM_PORTS : r / 2;

    nt_egress_channel #(
        .NUM_PORTS   (NUM_PORTS),
        .CHANNEL     (r),
        .KEY_W       (KEY_W),
        .BANK_INDEX_W(NB_W),
        .DESC_INDEX_W(DESC_INDEX_W)
    ) u_channel (
        .clk         (clk),
        .rst_n       (rst_n),
        .remark      (remark[DEST]),
        .port_idle   (line_idle[LINE]),
        .in_frame    (channel_in_frame[r]),
        .link        (channel_link[r].channel),
        .req_valid   (reader_req_valid[r]),
        .req_cell    (reader_req_cell[r]),
        .req_key     (reader_req_key[r]),
        .req_copies  (reader_req_copies[r]),
        .req_discard (reader_discard[r]),
        .grant       (reader_grant[r]),
        .rsp_hit     (reader_rsp_hit[r]),
        .rsp_data    (bank_rd.rsp_data),
        .rsp_link    (bank_rd.rsp_link),
        .read_counts (read_counts[r]),
        .defer_valid (defer_valid[r]),
        .defer_cell  (defer_cell[r]),
        .defer_bank  (defer_bank[r]),
        .defer_copies(defer_copies[r]),
        .defer_take  (defer_take[r]),
        .credit_valid(credit_valid[r]),
        .credit_port (credit_port[r]),
        .credit_class(credit_class[r]),
        .credit_cells(credit_cells[r]),
        .tx          (tx_channel[r].source)
    );

    assign tx_valid[r] = tx_channel[r].valid;
    assign tx_data[r] = tx_channel[r].data;
    assign tx_keep[r] = tx_channel[r].keep;
    assign tx_sop[r] = tx_channel[r].sop;
    assign tx_eop[r] = tx_channel[r].eop;
    assign tx_err[r] = tx_channel[r].err;
    assign tx_meta[r] = tx_channel[r].meta;
    assign mac_start_ok[r] = tx_channel[r].start_ok;
    assign tx_channel[r].ready = tx.ready[r];
  end

  assign tx.valid = tx_valid;
  assign tx.data = tx_data;
  assign tx.keep = tx_keep;
  assign tx.sop = tx_sop;
  assign tx.eop = tx_eop;
  assign tx.err = tx_err;
  assign tx.meta = tx_meta;
  assign tx.start_ok = mac_start_ok;

  assign credit.valid = credit_valid;
  assign credit.port = credit_port;
  assign credit.tclass = credit_class;
  assign credit.cells = credit_cells;

  // idle time of every port's transmit line, the host's last
  for (genvar p = 0; p <= NUM_PORTS; p++) begin : g_idle
    logic              busy;
    logic [IDLE_W-1:0] idle_count;

    if (p == NUM_PORTS) begin : g_host
      assign busy = channel_in_frame[HOST_CHANNEL];
    end else begin : g_port
      assign busy = channel_in_frame[2*p] || channel_in_frame[2*p+1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || busy) begin
        idle_count <= '0;
        line_idle[p] <= 1'b0;
      end else begin
        if (idle_count != IDLE_W'(IDLE_CYCLES)) begin
          idle_count <= idle_count + 1'b1;
        end
        line_idle[p] <= idle_count == IDLE_W'(IDLE_CYCLES);
      end
    end
  end

  // bank read arbitration and read counts
  logic [NUM_BANKS-1:0][NUM_CHANNELS-1:0] defer_grant;

  always_comb begin
    defer_take = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      defer_take = defer_take | defer_grant[b];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [             3:0] bank_copies;
    logic [READ_COUNT_W-1:0] bank_served;
    logic [NUM_CHANNELS-1:0] counting_grant;
    logic [READ_COUNT_W-1:0] counting_served;
    logic                    counting_read;
    logic                    held_read;
    logic                    defer_slot;
    logic [NUM_CHANNELS-1:0] defer_asking;
    logic                    defer_count_valid;
    cell_t                   defer_count_cell;
    logic [             3:0] defer_count_copies;
    logic                    hold_discard;
    logic                    count_valid;
    cell_t                   count_cell;
    logic [             3:0] count_copies;
    logic [READ_COUNT_W-1:0] count_served;
    logic                    unused_served;

    // A read counts only the readers whose frames have started. The others count the cell when
    // the editor releases it, in a cycle whose bank read counts nothing. Such a cycle also
    // follows no held bank cycle, because the buffer's free port takes a return three cycles
    // after one.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counting_grant <= '0;
        held_read <= 1'b0;
      end else begin
        counting_grant <= bank_grant[b] & read_counts;
        held_read <= bank_rd.hold[b];
      end
    end

    always_comb begin
      counting_served = '0;
      for (int r = 0; r < NUM_CHANNELS; r++) begin
        counting_served = counting_served + READ_COUNT_W'(counting_grant[r]);
      end
    end

    assign counting_read = counting_grant != '0;
    assign defer_slot = count_clear_done && !counting_read && !held_read;
    assign unused_served = ^bank_served;

    always_comb begin
      for (int r = 0; r < NUM_CHANNELS; r++) begin
        defer_asking[r] = defer_valid[r] && defer_bank[r] == NB_W'(b);
      end
    end

    nt_egress_defer_arb #(
        .NUM_READERS(NUM_CHANNELS)
    ) u_defer_arb (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot        (defer_slot),
        .asking      (defer_asking),
        .head_cell   (defer_cell),
        .head_copies (defer_copies),
        .grant       (defer_grant[b]),
        .count_valid (defer_count_valid),
        .count_cell  (defer_count_cell),
        .count_copies(defer_count_copies),
        .hold_discard(hold_discard)
    );

    always_comb begin
      count_valid = counting_read;
      count_cell = bank_cell[b];
      count_copies = bank_copies;
      count_served = counting_served;
      if (defer_count_valid) begin
        count_valid = 1'b1;
        count_cell = defer_count_cell;
        count_copies = defer_count_copies;
        count_served = READ_COUNT_W'(1);
      end
    end

    nt_egress_bank_arb #(
        .NUM_READERS(NUM_CHANNELS),
        .KEY_W      (KEY_W),
        .SERVED_W   (READ_COUNT_W)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable     (count_clear_done && !bank_rd.hold[b]),
        .req_valid  (bank_req_valid[b]),
        .req_discard(reader_discard),
        .hold_discard(hold_discard),
        .req_cell   (bank_req_cell[b]),
        .req_key    (bank_req_key[b]),
        .req_copies (reader_req_copies),
        .grant      (bank_grant[b]),
        .bank_valid (bank_valid[b]),
        .bank_cell  (bank_cell[b]),
        .bank_copies(bank_copies),
        .bank_served(bank_served),
        .rsp_hit    (bank_rsp_hit[b])
    );

    nt_egress_read_count #(
        .CELLS_PER_BANK(CELLS_PER_BANK)
    ) u_count (
        .clk        (clk),
        .rst_n      (rst_n),
        .read_valid (count_valid),
        .read_cell  (count_cell),
        .read_copies(count_copies),
        .read_served(count_served),
        .free_valid (free_valid[b]),
        .free_cell  (free_cell[b]),
        .clear_done (bank_clear_done[b])
    );
  end

  assign bank_rd.req_valid = bank_valid;
  assign bank_rd.req_cell = bank_cell;
  assign free.valid = free_valid;
  assign free.cell_index = free_cell;
  assign count_clear_done = &bank_clear_done;

  // the block is cleared once the read counts and every admin gate list are
  assign clear_done = count_clear_done && admin_clearing == '0;

  // counter events
  always_comb begin
    cnt_ev = '0;
    for (int q = 0; q < MAX_DEST; q++) begin
      cnt_ev[q].inc[CNT_DROP_LINK] = drop_link[q];
      cnt_ev[q].inc[CNT_TX_OVERRUN] = tx_overrun[q];
    end
  end

endmodule
