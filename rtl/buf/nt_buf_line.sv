module nt_buf_line
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_LINES = 9,
    parameter int LINE = 0,
    parameter int NUM_INPUTS = 2,
    parameter int QUEUE_DEPTH = 2,
    localparam int PTR_W = clog2_min1(QUEUE_DEPTH),
    localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic        [NUM_INPUTS-1:0]                 beat_valid,
    input  logic        [NUM_INPUTS-1:0][           1:0] push_valid,
    input  logic        [NUM_INPUTS-1:0][1:0][BANK_W-1:0] push_bank,
    input  cell_write_t [NUM_INPUTS-1:0][           1:0] push_entry,
    output logic        [NUM_INPUTS-1:0][ NUM_BANKS-1:0] room,

    output logic        [NUM_BANKS-1:0] write_valid,
    output cell_write_t [NUM_BANKS-1:0] write_entry
);

  // bank b of this line is written in cycles t with (t - LINE - SLOT_STRIDE * b) mod NUM_LINES
  // equal to zero, counted from the first cycle after reset
  localparam int SLOT_STRIDE = 2;
  localparam int RESET_PHASE = (NUM_LINES - LINE % NUM_LINES) % NUM_LINES;

  logic [NUM_LINES-1:0] phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= NUM_LINES'(1) << RESET_PHASE;
    end else begin
      phase_q <= {phase_q[NUM_LINES-2:0], phase_q[NUM_LINES-1]};
    end
  end

  logic [NUM_BANKS-1:0][COUNT_W-1:0] queue_count;
  logic [NUM_BANKS-1:0]              queue_room;
  logic [NUM_BANKS-1:0]              queue_push;

  // an input pushes only while no earlier input has a beat, so a bank takes one push a cycle
  logic        [NUM_INPUTS-1:0] line_taken;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_room
    if (i == 0) begin : g_first
      assign line_taken[i] = 1'b0;
    end else begin : g_later
      assign line_taken[i] = beat_valid[i-1:0] != '0;
    end

    assign room[i] = line_taken[i] ? '0 : queue_room;
  end

  function automatic logic [PTR_W-1:0] step(input logic [PTR_W-1:0] pointer);
    return (32'(pointer) == QUEUE_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // one queue a bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    cell_write_t               queue_q [QUEUE_DEPTH];
    logic        [  PTR_W-1:0] read_q;
    logic        [  PTR_W-1:0] write_q;
    logic        [COUNT_W-1:0] count_q;
    logic                      push;
    cell_write_t               push_data;
    logic                      pop;

    always_comb begin
      push = 1'b0;
      push_data = '0;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        for (int k = 0; k < 2; k++) begin
          if (beat_valid[i] && push_valid[i][k] && push_bank[i][k] == BANK_W'(b)) begin
            push = 1'b1;
            push_data |= push_entry[i][k];
          end
        end
      end
    end

    assign pop = phase_q[SLOT_STRIDE*b] && count_q != '0;
    assign queue_room[b] = 32'(count_q) < QUEUE_DEPTH;
    assign queue_count[b] = count_q;
    assign queue_push[b] = push;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_q  <= '0;
        write_q <= '0;
        count_q <= '0;
      end else begin
        if (push) begin
          write_q <= step(write_q);
        end
        if (pop) begin
          read_q <= step(read_q);
        end
        count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        queue_q[write_q] <= push_data;
      end
    end

    assign write_valid[b] = pop;
    assign write_entry[b] = queue_q[read_q];
  end

endmodule
