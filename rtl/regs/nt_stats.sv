module nt_stats
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int METER_COUNT = 1024
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  port_cnt_ev_t       [MAX_DEST-1:0] events,
    // per-filter, per-meter, per-recovery and per-generator counters
    input  family_ev_t       [FAMILY_NUM-1:0] family_ev,
    // updates of individual recovery functions, the second recovery update of a cycle
    input  family_ev_t                        recovery_individual_ev,
           nt_reg_bus_if.device               family_bus,
           nt_cnt_rd_if.server                rd,
    output logic                              clear_done
);

  // counter families
  localparam int FAMILY_ROWS[FAMILY_NUM] = '{FILTER_COUNT, METER_COUNT, FRER_COUNT, FRER_COUNT};

  logic [FAMILY_NUM-1:0]                           family_snap_start;
  logic [FAMILY_INDEX_W-1:0]                       family_snap_row;
  logic [FAMILY_NUM-1:0]                           family_snap_done;
  logic [FAMILY_NUM-1:0][FAMILY_CNT_NUM-1:0][63:0] family_snap_data;
  logic [FAMILY_NUM-1:0]                           family_clear_done;
  logic                                            port_clear_done;

  // the recovery family takes two updates a cycle, one a part
  for (genvar f = 0; f < FAMILY_NUM; f++) begin : g_family
    localparam int ROWS_F = FAMILY_ROWS[f];
    localparam int PARTS_F = f == FAMILY_RECOVERY ? 2 : 1;

    family_ev_t [PARTS_F-1:0] family_ev_f;

    if (f == FAMILY_RECOVERY) begin : g_two
      assign family_ev_f = {recovery_individual_ev, family_ev[f]};
    end else begin : g_one
      assign family_ev_f = family_ev[f];
    end

    nt_stats_family #(
        .ROWS (ROWS_F),
        .PARTS(PARTS_F)
    ) u_family (
        .clk       (clk),
        .rst_n     (rst_n),
        .ev        (family_ev_f),
        .snap_start(family_snap_start[f]),
        .snap_row  (family_snap_row),
        .snap_done (family_snap_done[f]),
        .snap_data (family_snap_data[f]),
        .clear_done(family_clear_done[f])
    );
  end

  nt_stats_family_regs #(
      .METER_COUNT(METER_COUNT)
  ) u_family_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .bus       (family_bus),
      .snap_start(family_snap_start),
      .snap_row  (family_snap_row),
      .snap_done (family_snap_done),
      .snap_data (family_snap_data),
      .clear_done(family_clear_done)
  );

  // The flags are joined in a register, because the RAM's read enable and the register file's
  // command paths wait on the result.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_done <= 1'b0;
    end else begin
      clear_done <= port_clear_done && &family_clear_done;
    end
  end

  localparam int ROWS = MAX_DEST * PORT_CNT_NUM;
  localparam int ROW_W = $clog2(ROWS);
  localparam int CNT_SEL_W = $clog2(PORT_CNT_NUM);
  localparam int COUNTER_W = 64;
  localparam int HALF_W = COUNTER_W / 2;

  // a client read takes the ram read port for one cycle and is accepted at most once in
  // READ_SPACING cycles, so the sweep returns to every row within SWEEP_BOUND cycles
  localparam int READ_SPACING = 4;
  localparam int SWEEP_BOUND = (ROWS * READ_SPACING + READ_SPACING - 2) / (READ_SPACING - 1);
  localparam int EVENT_BYTES_MAX = (1 << (LEN_W + 1)) - 1;
  localparam int ACC_COUNT_W = $clog2(SWEEP_BOUND + 1);
  localparam int ACC_BYTES_W = $clog2(SWEEP_BOUND * EVENT_BYTES_MAX + 1);
  localparam int ACC_W = ACC_BYTES_W;
  localparam int SUM_W = ACC_W + 1;

  localparam port_mask_t PORT_PRESENT = port_mask_t'((1 << NUM_PORTS) - 1)
      | (port_mask_t'(1) << HOST_PORT);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ACC_W-1:0] acc_t;

  // accumulators, every one seen ACC_W wide; the array spans every port number an index can
  // hold, so no read passes its end
  localparam int PORT_SLOTS = 1 << PORT_W;
  acc_t [PORT_SLOTS-1:0][PORT_CNT_NUM-1:0] acc;

  // sweep
  row_t sweep_row;
  logic clearing;
  logic sweep_issue;
  logic [PORT_W-1:0] sweep_port;
  logic [CNT_SEL_W-1:0] sweep_cnt;
  logic s1_valid;
  logic s1_clear;
  row_t s1_row;
  acc_t s1_snap;
  logic s2_valid;
  logic s2_last;
  row_t s2_row;
  acc_t s2_snap;
  logic [HALF_W-1:0] s2_low;
  logic s2_carry;
  logic [HALF_W-1:0] s2_high_base;
  logic [HALF_W:0] s1_low_sum;
  logic [HALF_W-1:0] s1_base_low;

  // client reads
  logic read_take;
  logic read_busy;
  logic read_ram;
  logic read_in_range;
  row_t read_row;
  logic [PORT_W-1:0] read_port;
  logic [CNT_SEL_W-1:0] read_cnt;
  logic [SUM_W-1:0] read_extra_next;
  logic r1_valid;
  logic r1_ram;
  logic [SUM_W-1:0] r1_extra;
  logic [HALF_W:0] r1_low_sum;
  logic r2_valid;
  logic [HALF_W-1:0] r2_low;
  logic r2_carry;
  logic [HALF_W-1:0] r2_high_base;
  logic rsp_valid;
  logic [COUNTER_W-1:0] rsp_data;

  // ram
  logic ram_read_enable;
  row_t ram_read_addr;
  logic [COUNTER_W-1:0] ram_read_data;
  logic ram_write_enable;
  row_t ram_write_addr;
  logic [COUNTER_W-1:0] ram_write_data;

  // sweep row order is port * 32 + counter, matching the read index
  assign sweep_port  = sweep_row[CNT_SEL_W+:PORT_W];
  assign sweep_cnt   = sweep_row[CNT_SEL_W-1:0];
  assign sweep_issue = !read_ram;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_row <= '0;
      clearing  <= 1'b1;
    end else if (sweep_issue) begin
      if (sweep_row == row_t'(ROWS - 1)) begin
        sweep_row <= '0;
        clearing  <= 1'b0;
      end else begin
        sweep_row <= sweep_row + 1'b1;
      end
    end
  end

  // accumulators; the byte counts go with the frame counters
  for (genvar p = 0; p < MAX_DEST; p++) begin : g_acc_port
    for (genvar n = 0; n < PORT_CNT_NUM; n++) begin : g_acc_cnt
      localparam bit BYTES = n == CNT_RX_BYTES || n == CNT_TX_BYTES;
      localparam int WIDTH = BYTES ? ACC_BYTES_W : ACC_COUNT_W;
      localparam row_t ROW = row_t'(p * PORT_CNT_NUM + n);

      if (PORT_PRESENT[p]) begin : g_present
        logic [WIDTH-1:0] value;
        logic [WIDTH-1:0] increment;

        if (n == CNT_RX_BYTES) begin : g_rx_bytes
          assign increment = events[p].inc[CNT_RX_FRAMES] ? WIDTH'(events[p].rx_bytes) : '0;
        end else if (n == CNT_TX_BYTES) begin : g_tx_bytes
          assign increment = events[p].inc[CNT_TX_FRAMES] ? WIDTH'(events[p].tx_bytes) : '0;
        end else begin : g_count
          assign increment = WIDTH'(events[p].inc[n]);
        end

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            value <= '0;
          end else if (sweep_issue && sweep_row == ROW) begin
            value <= increment;
          end else begin
            value <= value + increment;
          end
        end

        if (WIDTH < ACC_W) begin : g_narrow
          assign acc[p][n] = ACC_W'(value);
        end else begin : g_wide
          assign acc[p][n] = value;
        end
      end else begin : g_absent
        assign acc[p][n] = '0;
      end
    end
  end

  for (genvar p = MAX_DEST; p < PORT_SLOTS; p++) begin : g_acc_pad
    assign acc[p] = '0;
  end

  // the byte counters carry no pulse of their own, and absent ports report nothing
  logic unused_events;
  always_comb begin
    unused_events = 1'b0;
    for (int p = 0; p < MAX_DEST; p++) begin
      unused_events ^= events[p].inc[CNT_RX_BYTES] ^ events[p].inc[CNT_TX_BYTES];
      if (!PORT_PRESENT[p]) begin
        unused_events ^= ^events[p];
      end
    end
  end

  // sweep stage 1: low half of the sum, the first pass adds to zero to clear the ram
  assign s1_base_low = s1_clear ? '0 : ram_read_data[HALF_W-1:0];
  assign s1_low_sum  = {1'b0, s1_base_low} + (HALF_W + 1)'(s1_snap);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= sweep_issue;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_issue) begin
      s1_row   <= sweep_row;
      s1_clear <= clearing;
      s1_snap  <= acc[sweep_port][sweep_cnt];
    end
    s2_row <= s1_row;
    s2_snap <= s1_snap;
    s2_last <= s1_clear && s1_row == row_t'(ROWS - 1);
    s2_low <= s1_low_sum[HALF_W-1:0];
    s2_carry <= s1_low_sum[HALF_W];
    s2_high_base <= s1_clear ? '0 : ram_read_data[COUNTER_W-1:HALF_W];
  end

  // sweep stage 2: high half and write back
  assign ram_write_enable = s2_valid;
  assign ram_write_addr   = s2_row;
  assign ram_write_data   = {s2_high_base + HALF_W'(s2_carry), s2_low};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_clear_done <= 1'b0;
    end else if (s2_valid && s2_last) begin
      port_clear_done <= 1'b1;
    end
  end

  // client reads; the read takes the ram port and the sweep waits a cycle
  assign read_port = rd.req_index[CNT_SEL_W+:PORT_W];
  assign read_cnt = rd.req_index[CNT_SEL_W-1:0];
  assign read_row = rd.req_index[ROW_W-1:0];
  assign read_in_range = rd.req_index < 16'(ROWS);
  assign rd.req_ready = !read_busy;
  assign read_take = rd.req_valid && !read_busy;
  assign read_ram = read_take && read_in_range && clear_done;

  // the pending sum is the accumulator plus a snapshot the sweep has taken and not yet written
  always_comb begin
    acc_t in_flight;
    in_flight = '0;
    if (s1_valid && s1_row == read_row) begin
      in_flight = s1_snap;
    end
    if (s2_valid && s2_row == read_row) begin
      in_flight = s2_snap;
    end
    read_extra_next = SUM_W'(acc[read_port][read_cnt]) + SUM_W'(in_flight);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      r1_valid  <= 1'b0;
      r2_valid  <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      if (read_take) begin
        read_busy <= 1'b1;
      end else if (rsp_valid) begin
        read_busy <= 1'b0;
      end
      r1_valid  <= read_take;
      r2_valid  <= r1_valid;
      rsp_valid <= r2_valid;
    end
  end

  assign r1_low_sum = r1_ram ? {1'b0, ram_read_data[HALF_W-1:0]} + (HALF_W + 1)'(r1_extra) : '0;

  always_ff @(posedge clk) begin
    if (read_take) begin
      r1_ram   <= read_ram;
      r1_extra <= read_extra_next;
    end
    r2_low <= r1_low_sum[HALF_W-1:0];
    r2_carry <= r1_low_sum[HALF_W];
    r2_high_base <= r1_ram ? ram_read_data[COUNTER_W-1:HALF_W] : '0;
    if (r2_valid) begin
      rsp_data <= {r2_high_base + HALF_W'(r2_carry), r2_low};
    end
  end

  assign rd.rsp_valid = rsp_valid;
  assign rd.rsp_data = rsp_data;

  // counter ram
  assign ram_read_enable = read_ram || sweep_issue;
  assign ram_read_addr = read_ram ? read_row : sweep_row;

  nt_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(COUNTER_W)
  ) u_ram (
      .clk            (clk),
      .write_enable   (ram_write_enable),
      .write_addr     (ram_write_addr),
      .write_data     (ram_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (ram_read_enable),
      .read_addr      (ram_read_addr),
      .read_data      (ram_read_data)
  );

endmodule
