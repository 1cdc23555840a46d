module nt_buf_admit
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input  logic                                        req_valid,
    input  port_mask_t                                  req_dest,
    input  logic       [     MAX_DEST-1:0][CLASS_W-1:0] req_class,
    input  logic       [FRAME_CELLS_W-1:0]              req_cells,
    input  logic       [       BANK_W-1:0]              req_first_bank,
    output logic                                        rsp_valid,
    output port_mask_t                                  rsp_admit,

    input port_mask_t desc_avail,

    input logic [NUM_CHANNELS-1:0]                    credit_valid,
    input logic [NUM_CHANNELS-1:0][      CLASS_W-1:0] credit_class,
    input logic [NUM_CHANNELS-1:0][FRAME_CELLS_W-1:0] credit_cells,

    input logic [NUM_BANKS-1:0] free_valid
);

  localparam int SUM_W = CELL_COUNT_W + 1;
  localparam int FREE_COUNT_W = $clog2(NUM_BANKS + 1);

  function automatic port_mask_t present_ports();
    port_mask_t mask;
    mask = '0;
    for (int q = 0; q < MAX_DEST; q++) begin
      mask[q] = (q < NUM_PORTS) || (q == HOST_PORT);
    end
    return mask;
  endfunction

  localparam port_mask_t PRESENT = present_ports();

  // reader channel of each port: readers 2q and 2q + 1 serve network port q
  function automatic int unsigned reader_port(int unsigned reader);
    return (reader == 2 * NUM_PORTS) ? HOST_PORT : reader / 2;
  endfunction

  logic [CELL_COUNT_W-1:0] queue_count[MAX_DEST][NUM_CLASSES];
  logic [CELL_COUNT_W-1:0] port_count[MAX_DEST];
  logic [CELL_COUNT_W-1:0] pool_count;

  // stage 0: counts of the request, plus its own cells
  logic s0_valid;
  port_mask_t s0_dest;
  logic [MAX_DEST-1:0][CLASS_W-1:0] s0_class;
  logic [FRAME_CELLS_W-1:0] s0_cells;
  logic [SUM_W-1:0] s0_queue_sum[MAX_DEST];
  logic [SUM_W-1:0] s0_port_sum[MAX_DEST];
  logic [SUM_W-1:0] s0_pool_sum;
  logic [CELL_COUNT_W-1:0] s0_class_min[MAX_DEST];
  logic [CELL_COUNT_W-1:0] s0_class_max[MAX_DEST];
  logic [CELL_COUNT_W-1:0] s0_port_max[MAX_DEST];
  logic [SUM_W-1:0] pool_limit_q;
  logic [SUM_W-1:0] total_limit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    s0_dest <= req_dest & PRESENT;
    s0_class <= req_class;
    s0_cells <= req_cells;
    s0_pool_sum <= SUM_W'(pool_count) + SUM_W'(req_cells);
    for (int q = 0; q < MAX_DEST; q++) begin
      s0_queue_sum[q] <= SUM_W'(queue_count[q][req_class[q]]) + SUM_W'(req_cells);
      s0_port_sum[q]  <= SUM_W'(port_count[q]) + SUM_W'(req_cells);
      s0_class_min[q] <= cfg.port[q].class_min_cells[req_class[q]];
      s0_class_max[q] <= cfg.port[q].class_max_cells[req_class[q]];
      s0_port_max[q]  <= cfg.port[q].port_max_cells;
    end
    pool_limit_q <= SUM_W'(cfg.pool_cells);
  end

  // a headroom beyond the pool leaves a limit of zero rather than a wrapped one
  always_ff @(posedge clk) begin
    total_limit_q <= (SUM_W'(cfg.headroom_cells) < SUM_W'(POOL_CELLS)) ?
        SUM_W'(POOL_CELLS) - SUM_W'(cfg.headroom_cells) : '0;
  end

  // stage 1: add the charges still in flight and decide each copy
  logic s1_valid;
  port_mask_t s1_admit;
  logic [MAX_DEST-1:0][CLASS_W-1:0] s1_class;
  logic [FRAME_CELLS_W-1:0] s1_cells;
  logic s2_valid;
  port_mask_t s2_admit;
  logic [MAX_DEST-1:0][CLASS_W-1:0] s2_class;
  logic [FRAME_CELLS_W-1:0] s2_cells;
  logic s1_charged;
  logic s2_charged;
  port_mask_t admit;
  logic [SUM_W-1:0] pool_total;
  logic banks_ok;

  assign s1_charged = s1_valid && s1_admit != '0;
  assign s2_charged = s2_valid && s2_admit != '0;

  always_comb begin
    pool_total = s0_pool_sum;
    if (s1_charged) begin
      pool_total += SUM_W'(s1_cells);
    end
    if (s2_charged) begin
      pool_total += SUM_W'(s2_cells);
    end
  end

  // every bank within its share of the headroom
  nt_buf_admit_bank #(
      .NUM_BANKS (NUM_BANKS),
      .POOL_CELLS(POOL_CELLS)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .headroom_cells(cfg.headroom_cells),
      .req_cells     (req_cells),
      .req_first_bank(req_first_bank),
      .banks_ok      (banks_ok),
      .s1_charged    (s1_charged),
      .s2_charged    (s2_charged),
      .free_valid    (free_valid)
  );

  always_comb begin
    for (int q = 0; q < MAX_DEST; q++) begin
      logic [SUM_W-1:0] queue_total;
      logic [SUM_W-1:0] port_total;
      logic reserved_ok;
      logic shared_ok;
      queue_total = s0_queue_sum[q];
      port_total  = s0_port_sum[q];
      if (s1_valid && s1_admit[q]) begin
        port_total += SUM_W'(s1_cells);
        if (s1_class[q] == s0_class[q]) begin
          queue_total += SUM_W'(s1_cells);
        end
      end
      if (s2_valid && s2_admit[q]) begin
        port_total += SUM_W'(s2_cells);
        if (s2_class[q] == s0_class[q]) begin
          queue_total += SUM_W'(s2_cells);
        end
      end
      reserved_ok = queue_total <= SUM_W'(s0_class_min[q]) && pool_total <= total_limit_q;
      shared_ok = queue_total <= SUM_W'(s0_class_max[q]) && port_total <= SUM_W'(s0_port_max[q]) &&
          pool_total <= pool_limit_q && pool_total <= total_limit_q;
      admit[q] = s0_valid && s0_dest[q] && desc_avail[q] && banks_ok && (reserved_ok || shared_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_admit <= admit;
    s1_class <= s0_class;
    s1_cells <= s0_cells;
    s2_admit <= s1_admit;
    s2_class <= s1_class;
    s2_cells <= s1_cells;
  end

  assign rsp_valid = s1_valid;
  assign rsp_admit = s1_valid ? s1_admit : '0;

  // credits and frees, one cycle late so that the counters see registered terms
  logic [NUM_CHANNELS-1:0] credit_valid_q;
  logic [NUM_CHANNELS-1:0][CLASS_W-1:0] credit_class_q;
  logic [NUM_CHANNELS-1:0][FRAME_CELLS_W-1:0] credit_cells_q;
  logic [FREE_COUNT_W-1:0] freed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_q <= '0;
      freed_q <= '0;
    end else begin
      credit_valid_q <= credit_valid;
      freed_q <= FREE_COUNT_W'($countones(free_valid));
    end
  end

  always_ff @(posedge clk) begin
    credit_class_q <= credit_class;
    credit_cells_q <= credit_cells;
  end

  // counters
  logic [CELL_COUNT_W-1:0] queue_credit[MAX_DEST] [NUM_CLASSES];
  logic [CELL_COUNT_W-1:0] port_credit [MAX_DEST];

  always_comb begin
    for (int q = 0; q < MAX_DEST; q++) begin
      port_credit[q] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_credit[q][c] = '0;
      end
    end
    for (int r = 0; r < NUM_CHANNELS; r++) begin
      if (credit_valid_q[r]) begin
        port_credit[reader_port(r)] += CELL_COUNT_W'(credit_cells_q[r]);
        queue_credit[reader_port(r)][credit_class_q[r]] += CELL_COUNT_W'(credit_cells_q[r]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_count <= '0;
      for (int q = 0; q < MAX_DEST; q++) begin
        port_count[q] <= '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          queue_count[q][c] <= '0;
        end
      end
    end else begin
      pool_count <= pool_count + (s1_charged ? CELL_COUNT_W'(s1_cells) : '0) -
          CELL_COUNT_W'(freed_q);
      for (int q = 0; q < MAX_DEST; q++) begin
        logic [CELL_COUNT_W-1:0] charge;
        charge = (s1_valid && s1_admit[q]) ? CELL_COUNT_W'(s1_cells) : '0;
        port_count[q] <= port_count[q] + charge - port_credit[q];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          queue_count[q][c] <= queue_count[q][c] +
              ((s1_class[q] == CLASS_W'(c)) ? charge : '0) - queue_credit[q][c];
        end
      end
    end
  end

endmodule
