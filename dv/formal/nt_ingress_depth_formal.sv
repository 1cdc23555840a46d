module nt_ingress_depth_formal #(
    parameter int REQ_QUEUE_DEPTH = 3,
    parameter int PICK_BOUND = 26,
    parameter int SPAN_2 = 8,
    parameter int SPAN_3 = 18,
    parameter int SPAN_4 = 28
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop
);

  localparam int COUNT_W = $clog2(REQ_QUEUE_DEPTH + 1);
  localparam int HISTORY = 3;
  localparam int SINCE_W = $clog2(SPAN_4 + 1);
  localparam logic [SINCE_W-1:0] SINCE_MAX = SINCE_W'(SPAN_4);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // cycles since each of the last three writes, saturated at the widest span
  logic [HISTORY-1:0][SINCE_W-1:0] since_q;
  logic [HISTORY-1:0][SINCE_W-1:0] since_older;

  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      since_older[i] = (since_q[i] == SINCE_MAX) ? SINCE_MAX : since_q[i] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q <= {HISTORY{SINCE_MAX}};
    end else if (push) begin
      since_q <= {since_older[HISTORY-2:0], SINCE_W'(1)};
    end else begin
      since_q <= since_older;
    end
  end

  // arrival rule of the channel
  always_comb begin
    if (!rst_n) begin
      assume (!push);
    end
    if (push) begin
      assume (since_q[0] >= SINCE_W'(SPAN_2));
      assume (since_q[1] >= SINCE_W'(SPAN_3));
      assume (since_q[2] >= SINCE_W'(SPAN_4));
    end
  end

  // cycles since the write of each waiting request, head first, saturated past the bound
  localparam int WAIT_W = $clog2(PICK_BOUND + 2);
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(PICK_BOUND + 1);

  logic [REQ_QUEUE_DEPTH-1:0][WAIT_W-1:0] wait_q;
  logic [REQ_QUEUE_DEPTH-1:0][WAIT_W-1:0] wait_next;
  logic [COUNT_W-1:0] waiting_q;
  logic [COUNT_W-1:0] waiting_kept;

  always_comb begin
    wait_next = wait_q;
    waiting_kept = waiting_q;
    if (pop) begin
      for (int i = 0; i < REQ_QUEUE_DEPTH - 1; i++) begin
        wait_next[i] = wait_q[i+1];
      end
      waiting_kept = waiting_q - 1'b1;
    end
    for (int i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      if (wait_next[i] != WAIT_MAX) begin
        wait_next[i] = wait_next[i] + 1'b1;
      end
    end
    for (int i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      if (push && COUNT_W'(i) == waiting_kept) begin
        wait_next[i] = WAIT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
      waiting_q <= '0;
    end else begin
      wait_q <= wait_next;
      waiting_q <= waiting_kept + COUNT_W'(push);
    end
  end

  logic             empty;
  logic             full;
  logic [COUNT_W-1:0] count;
  logic             head;

  nt_fifo #(
      .WIDTH(1),
      .DEPTH(REQ_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(1'b0),
      .pop      (pop),
      .pop_data (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // The pipeline takes the head at any time, and no later than PICK_BOUND cycles after it was
  // made, which is PICK_BOUND + 1 cycles after its write.
  always_comb begin
    if (pop) begin
      assume (!empty);
    end
    if (rst_n && !empty && wait_q[0] == WAIT_MAX) begin
      assume (pop);
    end
  end

  // no request meets a full queue
  always_comb begin
    if (rst_n) begin
      assert (!(push && full));
      assert (waiting_q == count);
    end
  end

endmodule
