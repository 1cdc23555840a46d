module nt_buf_line_check
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_INPUTS = 2,
    parameter int QUEUE_DEPTH = 2,
    parameter int WRITE_WAIT_MAX = 16,
    localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [NUM_INPUTS-1:0]                         beat_valid,
    input logic [NUM_INPUTS-1:0][           1:0]         push_valid,
    input logic [NUM_INPUTS-1:0][1:0][BANK_W-1:0]        push_bank,
    input logic [NUM_INPUTS-1:0][ NUM_BANKS-1:0]         room,
    input logic [ NUM_BANKS-1:0]                         queue_push,
    input logic [ NUM_BANKS-1:0][   COUNT_W-1:0]         queue_count,
    input logic [ NUM_BANKS-1:0]                         write_valid
);

  localparam int AGE_W = 8;

  logic [7:0] longest_wait;
  logic [NUM_BANKS-1:0][7:0] bank_wait;

  always_comb begin
    longest_wait = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_wait[b] > longest_wait) begin
        longest_wait = bank_wait[b];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    int pushes;

    always_comb begin
      pushes = 0;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        for (int k = 0; k < 2; k++) begin
          if (beat_valid[i] && push_valid[i][k] && push_bank[i][k] == BANK_W'(b)) begin
            pushes++;
          end
        end
      end
    end

    // one push a cycle, and only into room
    one_push_a_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) pushes <= 1);

    push_into_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_push[b] |-> 32'(queue_count[b]) < QUEUE_DEPTH || write_valid[b]);

    queue_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count[b]) <= QUEUE_DEPTH);

    room_below_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        room[0][b] == (32'(queue_count[b]) < QUEUE_DEPTH));

    write_needs_cell :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid[b] |-> queue_count[b] != '0);

    // age of every queued cell from its push, oldest first
    logic [QUEUE_DEPTH-1:0][AGE_W-1:0] age_q;
    logic [QUEUE_DEPTH-1:0][AGE_W-1:0] shifted;

    for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_shift
      if (k < QUEUE_DEPTH - 1) begin : g_next
        assign shifted[k] = age_q[k+1];
      end else begin : g_last
        assign shifted[k] = age_q[k];
      end
    end
    logic [COUNT_W-1:0] kept;

    assign kept = queue_count[b] - COUNT_W'(write_valid[b]);

    always_ff @(posedge clk) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (queue_push[b] && 32'(kept) == k) begin
          age_q[k] <= AGE_W'(1);
        end else if (write_valid[b]) begin
          age_q[k] <= (shifted[k] == '1) ? shifted[k] : shifted[k] + 1'b1;
        end else begin
          age_q[k] <= (age_q[k] == '1) ? age_q[k] : age_q[k] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_wait[b] <= '0;
      end else if (write_valid[b] && age_q[0] > bank_wait[b]) begin
        bank_wait[b] <= age_q[0];
      end
    end

    // every cell is written within the proved bound of its push
    cell_written_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_count[b] != '0 |-> 32'(age_q[0]) <= WRITE_WAIT_MAX)
    else $error("bank %0d: a cell waited %0d cycles for its slot", b, age_q[0]);
  end

  // an input is refused only in a cycle in which an earlier input has a beat
  for (genvar i = 1; i < NUM_INPUTS; i++) begin : g_input
    room_held_for_one_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        room[i] != room[0] |-> beat_valid[i-1:0] != '0);
  end

endmodule
