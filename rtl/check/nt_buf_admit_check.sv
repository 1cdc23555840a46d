module nt_buf_admit_check
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int SUM_W = CELL_COUNT_W + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic       [         CELL_COUNT_W-1:0] headroom_cells,
    input logic       [                SUM_W-1:0] total_limit_q,
    input logic       [                SUM_W-1:0] bank_limit_q,
    input logic                                   req_valid,
    input port_mask_t                             req_dest,
    input logic                                   rsp_valid,
    input port_mask_t                             rsp_admit,
    input logic                                   s1_valid,
    input port_mask_t                             s1_admit,
    input logic       [        FRAME_CELLS_W-1:0] s1_cells,
    input logic       [         CELL_COUNT_W-1:0] pool_count,
    input logic       [$clog2(NUM_PORTS/2+1)-1:0] freed_q,
    input logic       [         CELL_COUNT_W-1:0] queue_count   [ MAX_DEST][NUM_CLASSES],
    input logic       [         CELL_COUNT_W-1:0] port_count    [ MAX_DEST],
    input logic       [         CELL_COUNT_W-1:0] queue_credit  [ MAX_DEST][NUM_CLASSES],
    input logic       [         CELL_COUNT_W-1:0] port_credit   [ MAX_DEST],
    input logic       [         CELL_COUNT_W-1:0] bank_count    [NUM_BANKS],
    input logic       [        FRAME_CELLS_W-1:0] s1_bank_cells [NUM_BANKS],
    input logic       [            NUM_BANKS-1:0] free_valid_q
);

  // answers two cycles after each request, within the destinations asked
  answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##2 rsp_valid);

  answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(req_valid, 2));

  answer_subset :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> (rsp_admit & ~$past(
      req_dest, 2
  )) == '0);

  // headroom limits a cycle after the headroom, zero where it passes the cells
  function automatic int floor_limit(int cells, int reserve);
    return (reserve < cells) ? cells - reserve : 0;
  endfunction

  int total_limit_expected;
  int bank_limit_expected;

  always_ff @(posedge clk) begin
    total_limit_expected <= floor_limit(POOL_CELLS, int'(headroom_cells));
    bank_limit_expected  <= floor_limit(POOL_CELLS / NUM_BANKS, int'(headroom_cells) / NUM_BANKS);
  end

  total_limit_floor :
  assert property (@(posedge clk) disable iff (!rst_n) int'(total_limit_q) == total_limit_expected);

  bank_limit_floor :
  assert property (@(posedge clk) disable iff (!rst_n) int'(bank_limit_q) == bank_limit_expected);

  // no count falls below zero or rises past the buffer; the terms are summed in registers
  // so that each check sees the values of the cycle that updates the count
  logic [SUM_W-1:0] pool_charge;
  logic pool_under_q;
  logic pool_over_q;
  logic [MAX_DEST-1:0] port_under_q;
  logic [MAX_DEST-1:0] port_over_q;
  logic [MAX_DEST-1:0][NUM_CLASSES-1:0] queue_under_q;
  logic [MAX_DEST-1:0][NUM_CLASSES-1:0] queue_over_q;
  logic [NUM_BANKS-1:0] bank_under_q;
  logic [NUM_BANKS-1:0] bank_over_q;
  logic [SUM_W-1:0] bank_sum;
  logic [SUM_W-1:0] bank_charge;

  always_comb begin
    bank_sum = '0;
    bank_charge = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_sum += SUM_W'(bank_count[b]);
      bank_charge += SUM_W'(s1_bank_cells[b]);
    end
  end

  assign pool_charge = (s1_valid && s1_admit != '0) ? SUM_W'(s1_cells) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_under_q  <= 1'b0;
      pool_over_q   <= 1'b0;
      port_under_q  <= '0;
      port_over_q   <= '0;
      queue_under_q <= '0;
      queue_over_q  <= '0;
      bank_under_q  <= '0;
      bank_over_q   <= '0;
    end else begin
      pool_under_q <= SUM_W'(freed_q) > SUM_W'(pool_count) + pool_charge;
      pool_over_q  <= 32'(pool_count) > POOL_CELLS;
      for (int q = 0; q < MAX_DEST; q++) begin
        logic [SUM_W-1:0] charge;
        charge = (s1_valid && s1_admit[q]) ? SUM_W'(s1_cells) : '0;
        port_under_q[q] <= SUM_W'(port_credit[q]) > SUM_W'(port_count[q]) + charge;
        port_over_q[q]  <= 32'(port_count[q]) > POOL_CELLS;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          queue_under_q[q][c] <= SUM_W'(queue_credit[q][c]) > SUM_W'(queue_count[q][c]) + charge;
          queue_over_q[q][c]  <= queue_count[q][c] > port_count[q];
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [SUM_W-1:0] charge;
        charge = (s1_valid && s1_admit != '0) ? SUM_W'(s1_bank_cells[b]) : '0;
        bank_under_q[b] <= SUM_W'(free_valid_q[b]) > SUM_W'(bank_count[b]) + charge;
        bank_over_q[b]  <= 32'(bank_count[b]) > POOL_CELLS / NUM_BANKS;
      end
    end
  end

  pool_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_under_q);

  pool_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_over_q);

  port_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) port_under_q == '0);

  port_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) port_over_q == '0);

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_under_q == '0);

  queue_within_port :
  assert property (@(posedge clk) disable iff (!rst_n) queue_over_q == '0);

  bank_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) bank_under_q == '0);

  bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) bank_over_q == '0);

  // the banks split every charge and every free of the pool
  pool_is_bank_sum :
  assert property (@(posedge clk) disable iff (!rst_n) bank_sum == SUM_W'(pool_count));

  charge_split :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> bank_charge == SUM_W'(s1_cells));

endmodule
