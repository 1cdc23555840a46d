module nt_buf_free
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_CHANNELS = 17,
    parameter int PREFETCH_DEPTH = 4,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int BANK_CELLS = POOL_CELLS / NUM_BANKS,
    localparam int BANK_CELL_W = $clog2(BANK_CELLS)
) (
    input logic clk,
    input logic rst_n,

    input logic  free_valid,
    input cell_t free_cell,

    input  logic  [NUM_CHANNELS-1:0] ret_req,
    input  cell_t [NUM_CHANNELS-1:0] ret_cell,
    output logic  [NUM_CHANNELS-1:0] ret_grant,

    input  logic  [NUM_CHANNELS-1:0] refill_req,
    output logic  [NUM_CHANNELS-1:0] refill_valid,
    output cell_t                    refill_cell,

    output logic [CELL_COUNT_W-1:0] free_count,
    output logic                    hold_read
);

  localparam int PF_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  // never-used cells go first after reset
  logic [BANK_CELL_W:0] never_next_q;
  logic never_avail;

  assign never_avail = never_next_q != (BANK_CELL_W + 1)'(BANK_CELLS);

  // Frees take the write port and returns wait for a cycle without one. A return that has waited
  // RETURN_PATIENCE cycles makes the bank skip one read, and the free that read would have made
  // FREE_LATENCY cycles later leaves the port to the return.
  localparam int RETURN_PATIENCE = 8;
  localparam int FREE_LATENCY = 3;
  localparam int RETURN_WAIT_BOUND = RETURN_PATIENCE + 1 + FREE_LATENCY;
  localparam int WAIT_W = $clog2(RETURN_WAIT_BOUND + 2);

  logic [NUM_CHANNELS-1:0] ret_arb_grant;
  logic push;
  cell_t push_cell;
  logic [WAIT_W-1:0] ret_wait;

  nt_buf_arb #(
      .N(NUM_CHANNELS)
  ) u_ret_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ret_req),
      .advance(!free_valid),
      .grant  (ret_arb_grant)
  );

  assign ret_grant = free_valid ? '0 : ret_arb_grant;
  assign push = free_valid || ret_req != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_wait  <= '0;
      hold_read <= 1'b0;
    end else begin
      if (ret_req == '0 || ret_grant != '0) begin
        ret_wait <= '0;
      end else if (ret_wait != '1) begin
        ret_wait <= ret_wait + 1'b1;
      end
      hold_read <= ret_req != '0 && ret_grant == '0 && ret_wait == WAIT_W'(RETURN_PATIENCE - 1);
    end
  end

  always_comb begin
    push_cell = free_cell;
    if (!free_valid) begin
      push_cell = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ret_arb_grant[c]) begin
          push_cell |= ret_cell[c];
        end
      end
    end
  end

  // freed-cell FIFO in RAM, with a few entries ready in flops
  logic [BANK_CELL_W-1:0] ram_write_q;
  logic [BANK_CELL_W-1:0] ram_read_q;
  logic [BANK_CELL_W:0] ram_count_q;
  logic read_inflight_q;
  logic read_issue;
  logic [BANK_CELL_W-1:0] ram_read_data;
  logic [BANK_CELL_W-1:0] ready_cell;
  logic ready_empty;
  logic ready_full;
  logic [PF_COUNT_W-1:0] ready_count;
  logic pop;
  logic pop_ready;

  assign read_issue = ram_count_q != '0 &&
      (32'(ready_count) + 32'(read_inflight_q)) < PREFETCH_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_write_q <= '0;
      ram_read_q <= '0;
      ram_count_q <= '0;
      read_inflight_q <= 1'b0;
    end else begin
      ram_write_q <= ram_write_q + BANK_CELL_W'(push);
      ram_read_q <= ram_read_q + BANK_CELL_W'(read_issue);
      ram_count_q <= ram_count_q + (BANK_CELL_W + 1)'(push) - (BANK_CELL_W + 1)'(read_issue);
      read_inflight_q <= read_issue;
    end
  end

  nt_ram_1r1w #(
      .DEPTH(BANK_CELLS),
      .WIDTH(BANK_CELL_W)
  ) u_fifo_ram (
      .clk            (clk),
      .write_enable   (push),
      .write_addr     (ram_write_q),
      .write_data     (push_cell[BANK_CELL_W-1:0]),
      .write_all_tiles(1'b0),
      .read_enable    (read_issue),
      .read_addr      (ram_read_q),
      .read_data      (ram_read_data)
  );

  nt_fifo #(
      .WIDTH(BANK_CELL_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_ready (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_inflight_q),
      .push_data(ram_read_data),
      .pop      (pop_ready),
      .pop_data (ready_cell),
      .empty    (ready_empty),
      .full     (ready_full),
      .count    (ready_count)
  );

  // one cell a cycle to the channels' spares
  logic [NUM_CHANNELS-1:0] refill_grant;
  cell_t pop_cell;

  assign pop = refill_req != '0 && (never_avail || !ready_empty);
  assign pop_ready = pop && !never_avail;
  assign pop_cell = never_avail ? cell_t'(never_next_q) : cell_t'(ready_cell);

  nt_buf_arb #(
      .N(NUM_CHANNELS)
  ) u_refill_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (refill_req),
      .advance(pop),
      .grant  (refill_grant)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      never_next_q <= '0;
      refill_valid <= '0;
      free_count   <= CELL_COUNT_W'(BANK_CELLS);
    end else begin
      if (pop && never_avail) begin
        never_next_q <= never_next_q + 1'b1;
      end
      refill_valid <= pop ? refill_grant : '0;
      free_count   <= free_count + CELL_COUNT_W'(push) - CELL_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    refill_cell <= pop_cell;
  end

endmodule
