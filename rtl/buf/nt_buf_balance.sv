module nt_buf_balance
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int BALANCE_SHIFT = 6
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_BANKS-1:0][CELL_COUNT_W-1:0] free_count,
    output logic [NUM_BANKS-1:0][      BANK_W-1:0] best_bank
);

  localparam int COARSE_W = CELL_COUNT_W - BALANCE_SHIFT;

  // free counts compared in coarse steps, so that frames ending together spread
  // over the banks by their preference until the imbalance reaches one step
  logic [NUM_BANKS-1:0][COARSE_W-1:0] coarse;
  logic [NUM_BANKS-1:0][  BANK_W-1:0] best;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_coarse
    assign coarse[b] = free_count[b][CELL_COUNT_W-1:BALANCE_SHIFT];
  end

  always_comb begin
    for (int p = 0; p < NUM_BANKS; p++) begin
      logic [COARSE_W-1:0] top;
      top = coarse[p];
      best[p] = BANK_W'(p);
      for (int i = 1; i < NUM_BANKS; i++) begin
        if (coarse[(p+i)%NUM_BANKS] > top) begin
          top = coarse[(p+i)%NUM_BANKS];
          best[p] = BANK_W'((p + i) % NUM_BANKS);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_BANKS; p++) begin
        best_bank[p] <= BANK_W'(p);
      end
    end else begin
      best_bank <= best;
    end
  end

endmodule
