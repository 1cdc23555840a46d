module nt_buf_headroom_check
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int SPARE_DEPTH = 2,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [CELL_COUNT_W-1:0]                   headroom_cells,
    input logic [NUM_CHANNELS-1:0][   NUM_BANKS-1:0] refill_req,
    input logic [   NUM_BANKS-1:0][CELL_COUNT_W-1:0] free_count
);

  // Most cells of one bank in one channel's pending list of 128 entries and 32 frame records,
  // with the frame being received and one frame partly returned: 54 with four banks, 80 with two.
  localparam int PENDING_BANK_CELLS = (NUM_BANKS == 4) ? 54 : 80;
  localparam int OUTSIDE_BANK_CELLS = NUM_CHANNELS * (SPARE_DEPTH + PENDING_BANK_CELLS);
  localparam int HEADROOM_MIN = NUM_BANKS * OUTSIDE_BANK_CELLS;

  if (NUM_BANKS != 2 && NUM_BANKS != 4) begin : g_banks_checked
    $error("pending cells of one bank counted for two and four banks only");
  end

  // the bound holds only while the headroom has stayed at its minimum since reset
  logic headroom_low_q;
  logic headroom_low;

  assign headroom_low = headroom_low_q || 32'(headroom_cells) < HEADROOM_MIN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headroom_low_q <= 1'b0;
    end else begin
      headroom_low_q <= headroom_low;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic spare_short;

    always_comb begin
      spare_short = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        spare_short |= refill_req[c][b];
      end
    end

    bank_never_empty :
    assert property (@(posedge clk) disable iff (!rst_n || headroom_low)
        spare_short |-> free_count[b] != '0)
    else
      $error(
          "bank %0d out of cells with HEADROOM_CELLS %0d, minimum %0d",
          b,
          headroom_cells,
          HEADROOM_MIN
      );

    cover_bank_spare_short :
    cover property (@(posedge clk) disable iff (!rst_n || headroom_low) spare_short);
  end

endmodule
