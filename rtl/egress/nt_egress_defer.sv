module nt_egress_defer
  import nt_pkg::*;
#(
    parameter int BANK_INDEX_W = 2,
    parameter int FRAME_SLOTS = 8,
    localparam int DEPTH = 2 * FRAME_SLOTS,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // cells of a started frame that were read before its start, up to two a cycle
    input logic  [1:0]                   push,
    input cell_t [1:0]                   push_cell,
    input logic  [1:0][BANK_INDEX_W-1:0] push_bank,
    input logic  [3:0]                   push_copies,

    // the oldest one, for a free slot of its bank's read count
    output logic                     head_valid,
    output cell_t                    head_cell,
    output logic  [BANK_INDEX_W-1:0] head_bank,
    output logic  [             3:0] head_copies,
    input  logic                     take,

    // room for every cell a frame can read before its start
    output logic room
);

  typedef struct packed {
    cell_t                   index;
    logic [BANK_INDEX_W-1:0] bank;
    logic [3:0]              copies;
  } entry_t;

  entry_t               entries    [DEPTH];
  logic   [  PTR_W-1:0] write_ptr;
  logic   [  PTR_W-1:0] read_ptr;
  logic   [COUNT_W-1:0] count;
  logic   [        1:0] push_count;
  logic   [  PTR_W-1:0] second_ptr;

  assign push_count = 2'(push[0]) + 2'(push[1]);
  assign second_ptr = write_ptr + PTR_W'(push[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(push_count);
      read_ptr <= read_ptr + PTR_W'(take);
      count <= count + COUNT_W'(push_count) - COUNT_W'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (push[0]) begin
      entries[write_ptr] <= '{index: push_cell[0], bank: push_bank[0], copies: push_copies};
    end
    if (push[1]) begin
      entries[second_ptr] <= '{index: push_cell[1], bank: push_bank[1], copies: push_copies};
    end
  end

  assign head_valid = count != '0;
  assign head_cell = entries[read_ptr].index;
  assign head_bank = entries[read_ptr].bank;
  assign head_copies = entries[read_ptr].copies;

  // A frame starts only while this leaves room for all it read before its start, and it pushes
  // nothing else before the next frame starts, so the FIFO never overflows.
  assign room = count <= COUNT_W'(DEPTH - FRAME_SLOTS);

endmodule
