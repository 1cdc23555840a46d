module nt_buf_admit_bank
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int SUM_W = CELL_COUNT_W + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [CELL_COUNT_W-1:0] headroom_cells,

    input  logic [FRAME_CELLS_W-1:0] req_cells,
    input  logic [       BANK_W-1:0] req_first_bank,
    output logic                     banks_ok,

    input logic s1_charged,
    input logic s2_charged,

    input logic [NUM_BANKS-1:0] free_valid
);

  localparam int BANK_CELLS = POOL_CELLS / NUM_BANKS;
  localparam int BANK_SHIFT = $clog2(NUM_BANKS);
  localparam logic [BANK_W-1:0] BANK_MASK = BANK_W'(NUM_BANKS - 1);

  // a frame's cells in one bank
  function automatic logic [FRAME_CELLS_W-1:0] bank_share(input logic [FRAME_CELLS_W-1:0] cells,
                                                          input logic [BANK_W-1:0] first_bank,
                                                          input logic [BANK_W-1:0] bank);
    logic [BANK_W-1:0] offset;
    logic [BANK_W-1:0] remainder;
    offset = (bank - first_bank) & BANK_MASK;
    remainder = BANK_W'(cells) & BANK_MASK;
    return (cells >> BANK_SHIFT) + FRAME_CELLS_W'(offset < remainder);
  endfunction

  logic [CELL_COUNT_W-1:0] bank_count[NUM_BANKS];

  // stage 0: each bank's count with the request's share
  logic [FRAME_CELLS_W-1:0] s0_bank_cells[NUM_BANKS];
  logic [SUM_W-1:0] s0_bank_sum[NUM_BANKS];
  logic [SUM_W-1:0] bank_limit_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [FRAME_CELLS_W-1:0] share;
      share = bank_share(req_cells, req_first_bank, BANK_W'(b));
      s0_bank_cells[b] <= share;
      s0_bank_sum[b]   <= SUM_W'(bank_count[b]) + SUM_W'(share);
    end
  end

  // a share of the headroom beyond the bank leaves a limit of zero rather than a wrapped one, and
  // zero refuses every request, since each has a cell in some bank
  logic [SUM_W-1:0] bank_reserve;

  assign bank_reserve = SUM_W'(headroom_cells >> BANK_SHIFT);

  always_ff @(posedge clk) begin
    bank_limit_q <= (bank_reserve < SUM_W'(BANK_CELLS)) ? SUM_W'(BANK_CELLS) - bank_reserve : '0;
  end

  // stage 1: add the shares still in flight, every bank within its limit
  logic [FRAME_CELLS_W-1:0] s1_bank_cells[NUM_BANKS];
  logic [FRAME_CELLS_W-1:0] s2_bank_cells[NUM_BANKS];
  logic [SUM_W-1:0] bank_total[NUM_BANKS];

  always_comb begin
    banks_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_total[b] = s0_bank_sum[b];
      if (s1_charged) begin
        bank_total[b] += SUM_W'(s1_bank_cells[b]);
      end
      if (s2_charged) begin
        bank_total[b] += SUM_W'(s2_bank_cells[b]);
      end
      banks_ok &= bank_total[b] <= bank_limit_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_bank_cells <= s0_bank_cells;
    s2_bank_cells <= s1_bank_cells;
  end

  // counts, with frees a cycle late like the pool's
  logic [NUM_BANKS-1:0] free_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_count[b] <= '0;
      end
    end else begin
      free_valid_q <= free_valid;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_count[b] <= bank_count[b] + (s1_charged ? CELL_COUNT_W'(s1_bank_cells[b]) : '0) -
            CELL_COUNT_W'(free_valid_q[b]);
      end
    end
  end

endmodule
