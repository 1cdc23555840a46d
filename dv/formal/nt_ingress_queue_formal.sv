module nt_ingress_queue_formal
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int REQ_QUEUE_DEPTH = 2,
    parameter int REQ_SPACING = 10,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CHANNELS-1:0] push
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int NUM_SOURCES = NUM_PORTS + 1;
  localparam int COUNT_W = $clog2(REQ_QUEUE_DEPTH + 1);
  localparam int SPACING_W = $clog2(REQ_SPACING + 1);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // request spacing of a port's two channels together, and of the host
  logic [NUM_SOURCES-1:0][SPACING_W-1:0] since_q;
  logic [NUM_SOURCES-1:0]                source_push;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    if (s < NUM_PORTS) begin : g_port
      assign source_push[s] = push[2*s] || push[2*s+1];

      always_comb begin
        assume (!(push[2*s] && push[2*s+1]));
      end
    end else begin : g_host
      assign source_push[s] = push[HOST_CHANNEL];
    end

    always_comb begin
      if (source_push[s]) begin
        assume (since_q[s] == SPACING_W'(REQ_SPACING));
      end
      if (!rst_n) begin
        assume (!source_push[s]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_q[s] <= SPACING_W'(REQ_SPACING);
      end else if (source_push[s]) begin
        since_q[s] <= SPACING_W'(1);
      end else if (since_q[s] != SPACING_W'(REQ_SPACING)) begin
        since_q[s] <= since_q[s] + 1'b1;
      end
    end
  end

  // arrival counter as in nt_ingress
  logic [ARRIVAL_W-1:0] cycle_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + ARRIVAL_W'(1);
    end
  end

  // request queues and the pipeline's arbitration
  nt_req_if #(.N(NUM_CHANNELS)) req ();

  logic                         pick_valid;
  ingress_req_t                 pick_req;
  logic [NUM_CHANNELS-1:0]      full;
  logic [NUM_CHANNELS-1:0]      empty;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] count;
  logic [NUM_CHANNELS-1:0][ARRIVAL_W-1:0] head_arrival;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    nt_fifo #(
        .WIDTH(ARRIVAL_W),
        .DEPTH(REQ_QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push[c]),
        .push_data(cycle_count + ARRIVAL_W'(1)),
        .pop      (req.valid[c] && req.ready[c]),
        .pop_data (head_arrival[c]),
        .empty    (empty[c]),
        .full     (full[c]),
        .count    (count[c])
    );

    always_comb begin
      req.req[c] = '0;
      req.req[c].arrival = head_arrival[c];
    end

    assign req.valid[c] = !empty[c];
  end

  nt_ingress_arb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .pick_valid(pick_valid),
      .pick_req  (pick_req)
  );

  // no request meets a full queue
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        assert (!(push[c] && full[c]));
      end
    end
  end

endmodule
