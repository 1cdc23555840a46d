module nt_stats_family
  import nt_pkg::*;
#(
    parameter  int ROWS  = 1024,
    parameter  int PARTS = 1,
    localparam int ROW_W = $clog2(ROWS)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  family_ev_t [         PARTS-1:0]       ev,
    // a copy of one row, each part taken in a cycle in which that part has no event
    input  logic                                  snap_start,
    input  logic       [FAMILY_INDEX_W-1:0]       snap_row,
    output logic                                  snap_done,
    output logic       [FAMILY_CNT_NUM-1:0][63:0] snap_data,
    output logic                                  clear_done
);

  localparam int COUNTER_W = 64;
  localparam int STEP_W = LEN_W + 1;
  localparam int LOW_W = 16;
  localparam int HIGH_W = COUNTER_W - LOW_W;
  localparam int HALF_W = COUNTER_W / 2;
  localparam int ROW_BITS = FAMILY_CNT_NUM * COUNTER_W;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [FAMILY_CNT_NUM-1:0][COUNTER_W-1:0] counters_t;
  typedef logic [FAMILY_CNT_NUM-1:0][LOW_W-1:0] lows_t;
  typedef logic [FAMILY_CNT_NUM-1:0][HIGH_W-1:0] highs_t;
  typedef logic [FAMILY_CNT_NUM-1:0][STEP_W-1:0] steps_t;

  // high bits plus one, each half incremented alone and the upper half chosen by the lower's carry
  localparam int SPLIT_W = HIGH_W / 2;

  function automatic logic [HIGH_W-1:0] plus_one(input logic [HIGH_W-1:0] value);
    logic [         SPLIT_W:0] low;
    logic [HIGH_W-SPLIT_W-1:0] high;
    low  = {1'b0, value[SPLIT_W-1:0]} + 1'b1;
    high = value[HIGH_W-1:SPLIT_W] + 1'b1;
    return {low[SPLIT_W] ? high : value[HIGH_W-1:SPLIT_W], low[SPLIT_W-1:0]};
  endfunction

  // the index bits above the family's rows are zero by the units' own ranges
  logic unused_index;

  always_comb begin
    unused_index = ^snap_row[FAMILY_INDEX_W-1:ROW_W];
    for (int part = 0; part < PARTS; part++) begin
      unused_index ^= ^ev[part].index[FAMILY_INDEX_W-1:ROW_W];
    end
  end

  // reset clear, one row of every tile a cycle in every part
  localparam int CLEAR_ROWS = ram_clear_rows(ROWS);

  logic clearing;
  row_t clear_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing  <= 1'b1;
      clear_row <= '0;
    end else if (clearing) begin
      clear_row <= clear_row + 1'b1;
      if (clear_row == row_t'(CLEAR_ROWS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // Done is shown a cycle after the clear ends, from a register of its own, because clearing
  // drives every write select of the RAMs and the register file's commands wait on done.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_done <= 1'b0;
    end else begin
      clear_done <= !clearing;
    end
  end

  // events to parts; a lone event goes to a part the copy has already read
  family_ev_t [PARTS-1:0] part_ev;
  logic       [PARTS-1:0] copy_need;
  logic       [PARTS-1:0] copy_have;
  logic       [PARTS-1:0] take_copy;
  logic                   copy_active;
  row_t                   copy_row;

  if (PARTS == 1) begin : g_one_part
    assign part_ev = ev;
  end else begin : g_two_parts
    logic lone;
    logic lone_to_second;

    assign lone = ev[0].valid ^ ev[1].valid;
    assign lone_to_second = copy_need[0];

    always_comb begin
      part_ev = ev;
      if (lone) begin
        part_ev = '0;
        part_ev[lone_to_second] = ev[0].valid ? ev[0] : ev[1];
      end
    end
  end

  // copy control
  logic      [PARTS-1:0] s4_copy;
  logic      [PARTS-1:0] s4_event;
  row_t      [PARTS-1:0] s4_row;
  counters_t [PARTS-1:0] s4_data;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      take_copy[part] = copy_need[part] && !part_ev[part].valid && !clearing;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_need   <= '0;
      copy_have   <= '0;
      copy_active <= 1'b0;
    end else if (snap_start) begin
      copy_need   <= '1;
      copy_have   <= '0;
      copy_active <= 1'b1;
    end else begin
      copy_need <= copy_need & ~take_copy;
      copy_have <= copy_have | s4_copy;
      if (copy_active && &copy_have) begin
        copy_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snap_start) begin
      copy_row <= row_t'(snap_row);
    end
  end

  // Read, add and write of each part. The RAM's read data is registered before any logic, so the
  // wires from the macros and the add each have a cycle, and the high bits are incremented ahead
  // of the low sum's carry, which then only selects.
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic                           take_event;
    row_t                           s0_row;
    steps_t                         s0_steps;
    logic                           s1_event;
    logic                           s1_copy;
    row_t                           s1_row;
    steps_t                         s1_steps;
    counters_t                      ram_read_data;
    logic                           s2_event;
    logic                           s2_copy;
    row_t                           s2_row;
    steps_t                         s2_steps;
    counters_t                      s2_ram;
    logic                           s2_from_s3;
    logic                           s2_from_s4;
    logic                           s2_from_s5;
    lows_t                          s2_base_low;
    highs_t                         s2_base_high;
    logic                           s3_event;
    logic                           s3_copy;
    row_t                           s3_row;
    lows_t                          s3_low;
    logic      [FAMILY_CNT_NUM-1:0] s3_carry;
    highs_t                         s3_high_base;
    highs_t                         s3_high_next;
    highs_t                         s3_high;
    counters_t                      s3_data;
    counters_t                      s5_data;

    // stage 0: the event or the copy reads its row
    assign take_event = part_ev[part].valid && !clearing;
    assign s0_row = take_event ? row_t'(part_ev[part].index) : copy_row;

    always_comb begin
      for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
        s0_steps[n] = '0;
        if (part_ev[part].inc[n]) begin
          s0_steps[n] = part_ev[part].add_bytes[n] ? part_ev[part].bytes : STEP_W'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        s1_event <= 1'b0;
        s1_copy <= 1'b0;
        s2_event <= 1'b0;
        s2_copy <= 1'b0;
        s3_event <= 1'b0;
        s3_copy <= 1'b0;
        s4_event[part] <= 1'b0;
        s4_copy[part] <= 1'b0;
      end else begin
        s1_event <= take_event;
        s1_copy <= take_copy[part];
        s2_event <= s1_event;
        s2_copy <= s1_copy;
        s3_event <= s2_event;
        s3_copy <= s2_copy;
        s4_event[part] <= s3_event;
        s4_copy[part] <= s3_copy;
      end
    end

    // stage 1: the read data is registered, and the rows of the three writes it cannot see
    // (made in this cycle and the next two) are compared for the forwarding select
    always_ff @(posedge clk) begin
      s1_row <= s0_row;
      s1_steps <= take_event ? s0_steps : '0;
      s2_row <= s1_row;
      s2_steps <= s1_steps;
      s2_ram <= ram_read_data;
      s2_from_s3 <= s2_event && s2_row == s1_row;
      s2_from_s4 <= s3_event && s3_row == s1_row;
      s2_from_s5 <= s4_event[part] && s4_row[part] == s1_row;
    end

    // stage 2: the row from the ram or a newer write, the low bits of the sum and the high bits
    // plus one
    always_comb begin
      for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
        s2_base_low[n]  = s2_ram[n][LOW_W-1:0];
        s2_base_high[n] = s2_ram[n][COUNTER_W-1:LOW_W];
        if (s2_from_s3) begin
          s2_base_low[n]  = s3_low[n];
          s2_base_high[n] = s3_high[n];
        end else if (s2_from_s4) begin
          s2_base_low[n]  = s4_data[part][n][LOW_W-1:0];
          s2_base_high[n] = s4_data[part][n][COUNTER_W-1:LOW_W];
        end else if (s2_from_s5) begin
          s2_base_low[n]  = s5_data[n][LOW_W-1:0];
          s2_base_high[n] = s5_data[n][COUNTER_W-1:LOW_W];
        end
      end
    end

    always_ff @(posedge clk) begin
      s3_row <= s2_row;
      s3_high_base <= s2_base_high;
      for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
        {s3_carry[n], s3_low[n]} <= (LOW_W + 1)'(s2_base_low[n]) + (LOW_W + 1)'(s2_steps[n]);
        s3_high_next[n] <= plus_one(s2_base_high[n]);
      end
      s4_row[part] <= s3_row;
      s4_data[part] <= s3_data;
      s5_data <= s4_data[part];
    end

    // stage 3: the high bits, then the write
    always_comb begin
      for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
        s3_high[n] = s3_carry[n] ? s3_high_next[n] : s3_high_base[n];
        s3_data[n] = {s3_high[n], s3_low[n]};
      end
    end

    nt_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(ROW_BITS)
    ) u_ram (
        .clk            (clk),
        .write_enable   (s3_event || clearing),
        .write_addr     (clearing ? clear_row : s3_row),
        .write_data     (clearing ? '0 : s3_data),
        .write_all_tiles(clearing),
        .read_enable    (take_event || take_copy[part]),
        .read_addr      (s0_row),
        .read_data      (ram_read_data)
    );
  end

  // the copy leaves once every part is held; the parts are added in two halves and the row is
  // registered before it leaves, so the holding registers take it from flops
  if (PARTS == 1) begin : g_one_copy
    assign snap_done = s4_copy[0];
    assign snap_data = s4_data[0];
  end else begin : g_sum_copy
    counters_t [         PARTS-1:0]                         held;
    logic                                                   sum_low_valid;
    logic      [FAMILY_CNT_NUM-1:0][HALF_W-1:0]             sum_low;
    logic      [FAMILY_CNT_NUM-1:0]                         sum_carry;
    logic      [FAMILY_CNT_NUM-1:0][ PARTS-1:0][HALF_W-1:0] sum_high;
    logic                                                   sum_valid;
    counters_t                                              sum;

    // a part already read follows every later write of the copied row
    always_ff @(posedge clk) begin
      for (int part = 0; part < PARTS; part++) begin
        if (s4_copy[part] || s4_event[part] && s4_row[part] == copy_row && copy_have[part]) begin
          held[part] <= s4_data[part];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sum_low_valid <= 1'b0;
        sum_valid <= 1'b0;
      end else begin
        sum_low_valid <= copy_active && &copy_have;
        sum_valid <= sum_low_valid;
      end
    end

    always_ff @(posedge clk) begin
      for (int n = 0; n < FAMILY_CNT_NUM; n++) begin
        {sum_carry[n], sum_low[n]} <= (HALF_W + 1)'(held[0][n][HALF_W-1:0]) +
            (HALF_W + 1)'(held[1][n][HALF_W-1:0]);
        sum_high[n][0] <= held[0][n][COUNTER_W-1:HALF_W];
        sum_high[n][1] <= held[1][n][COUNTER_W-1:HALF_W];
        sum[n] <= {sum_high[n][0] + sum_high[n][1] + HALF_W'(sum_carry[n]), sum_low[n]};
      end
    end

    assign snap_done = sum_valid;
    assign snap_data = sum;
  end

endmodule
