module nt_regs_txts
  import nt_pkg::*;
  import nt_regs_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    localparam int PTR_W = $clog2(TXTS_DEPTH),
    localparam int COUNT_W = $clog2(TXTS_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    nt_txts_if.sink txts,

    input  logic        pop,
    output logic        head_valid,
    output txts_entry_t head,
    output logic        stored,
    output logic        lost
);

  localparam int SOURCES = MAX_PORTS;
  localparam int RANK_W = $clog2(SOURCES + 1);
  localparam logic [SOURCES-1:0] PRESENT = SOURCES'((1 << NUM_PORTS) - 1);

  txts_entry_t [TXTS_DEPTH-1:0] entries;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count;

  logic [SOURCES-1:0] arriving;
  logic [SOURCES-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0] num_arriving;
  logic [COUNT_W-1:0] room;
  logic [SOURCES-1:0] accept;
  logic [COUNT_W-1:0] num_accepted;
  logic [SOURCES-1:0][PTR_W-1:0] slot;
  logic do_pop;

  // arrivals of one cycle are stored lowest port first
  assign arriving = txts.valid & PRESENT;

  always_comb begin
    logic [RANK_W-1:0] running;
    running = '0;
    for (int k = 0; k < SOURCES; k++) begin
      rank[k] = running;
      running = running + RANK_W'(arriving[k]);
    end
    num_arriving = running;
  end

  assign room   = COUNT_W'(TXTS_DEPTH) - count;
  assign do_pop = pop && count != '0;

  for (genvar k = 0; k < SOURCES; k++) begin : g_source
    assign accept[k] = arriving[k] && COUNT_W'(rank[k]) < room;
    assign slot[k]   = wr_ptr + rank[k][PTR_W-1:0];
  end

  assign num_accepted = (COUNT_W'(num_arriving) < room) ? COUNT_W'(num_arriving) : room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      stored <= 1'b0;
      lost   <= 1'b0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(num_accepted);
      rd_ptr <= rd_ptr + PTR_W'(do_pop);
      count  <= count + num_accepted - COUNT_W'(do_pop);
      stored <= |accept;
      lost   <= |(arriving & ~accept);
    end
  end

  // entry storage
  always_ff @(posedge clk) begin
    for (int s = 0; s < TXTS_DEPTH; s++) begin
      for (int k = 0; k < SOURCES; k++) begin
        if (accept[k] && slot[k] == PTR_W'(s)) begin
          entries[s] <= '{port: PORT_W'(k), tag: txts.tag[k], ts: txts.ts[k]};
        end
      end
    end
  end

  assign head_valid = count != '0;
  assign head = entries[rd_ptr];

endmodule
