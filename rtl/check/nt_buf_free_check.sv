module nt_buf_free_check
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_CHANNELS = 17,
    parameter int PREFETCH_DEPTH = 4,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int BANK_CELLS = POOL_CELLS / NUM_BANKS,
    localparam int BANK_CELL_W = $clog2(BANK_CELLS),
    localparam int PF_COUNT_W = $clog2(PREFETCH_DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     free_valid,
    input cell_t                    free_cell,
    input logic  [NUM_CHANNELS-1:0] ret_req,
    input logic  [NUM_CHANNELS-1:0] ret_grant,
    input logic                     push,
    input cell_t                    push_cell,
    input logic                     pop,
    input cell_t                    pop_cell,
    input logic  [NUM_CHANNELS-1:0] refill_req,
    input logic  [NUM_CHANNELS-1:0] refill_valid,
    input logic  [CELL_COUNT_W-1:0] free_count,
    input logic  [   BANK_CELL_W:0] never_next,
    input logic  [   BANK_CELL_W:0] ram_count,
    input logic                     read_inflight,
    input logic                     ready_full,
    input logic  [  PF_COUNT_W-1:0] ready_count,
    input logic                     hold_read
);

  // a skipped read leaves the port free this many cycles later, and a return never waits longer
  localparam int FREE_LATENCY = 3;
  localparam int RETURN_WAIT_BOUND = 12;

  // every cell leaves the free list once and comes back once
  logic [BANK_CELLS-1:0] allocated;
  logic alloc_twice;
  logic free_unallocated;
  cell_t popped_cell;
  cell_t pushed_cell;

  // flags are registered so that each check sees the shadow before its own update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      alloc_twice <= 1'b0;
      free_unallocated <= 1'b0;
    end else begin
      alloc_twice <= pop && allocated[pop_cell[BANK_CELL_W-1:0]];
      free_unallocated <= push && !allocated[push_cell[BANK_CELL_W-1:0]];
      popped_cell <= pop_cell;
      pushed_cell <= push_cell;
      if (pop) begin
        allocated[pop_cell[BANK_CELL_W-1:0]] <= 1'b1;
      end
      if (push) begin
        allocated[push_cell[BANK_CELL_W-1:0]] <= 1'b0;
      end
    end
  end

  cell_allocated_once :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_twice)
  else $error("cell %0d allocated twice", popped_cell);

  cell_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !free_unallocated)
  else $error("cell %0d freed while not allocated", pushed_cell);

  cell_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(push_cell) < BANK_CELLS);

  allocated_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> 32'(pop_cell) < BANK_CELLS);

  free_cell_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> 32'(free_cell) < BANK_CELLS);

  // counts agree with the list's parts
  free_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) <= BANK_CELLS);

  free_count_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count) == BANK_CELLS - 32'(never_next) + 32'(ram_count) + 32'(read_inflight) +
          32'(ready_count));

  ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight |-> !ready_full);

  // write port shared by frees and returns
  return_waits_for_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> ret_grant == '0);

  return_granted_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ret_grant));

  return_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (ret_grant & ~ret_req) == '0);

  // bounded wait of returns behind frees
  int return_wait;
  int longest_return_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_wait <= 0;
      longest_return_wait <= 0;
    end else begin
      return_wait <= (ret_req == '0 || ret_grant != '0) ? 0 : return_wait + 1;
      if (return_wait > longest_return_wait) begin
        longest_return_wait <= return_wait;
      end
    end
  end

  return_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) return_wait < RETURN_WAIT_BOUND);

  held_read_frees_port :
  assert property (@(posedge clk) disable iff (!rst_n) hold_read |-> ##FREE_LATENCY !free_valid);

  refill_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(refill_valid));

  refill_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> refill_req != '0);

endmodule
