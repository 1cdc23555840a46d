module nt_ingress_arrival_check #(
    parameter int NUM_PORTS = 8,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CHANNELS-1:0] queue_push
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int SPACING = 10;
  localparam int PREEMPT_SPAN_2 = 8;
  localparam int PREEMPT_SPAN_3 = 18;
  localparam int PREEMPT_SPAN_4 = 28;
  localparam int HISTORY = 3;
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  typedef logic [HISTORY-1:0][AGE_W-1:0] history_t;

  // Ages count from the queue write, one cycle before the request is made, which leaves every
  // distance unchanged.
  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? age : age + 1'b1;
  endfunction

  function automatic history_t aged(input history_t history, input logic [1:0] pushes);
    history_t next;
    for (int i = 0; i < HISTORY; i++) begin
      next[i] = older(history[i]);
    end
    for (int n = 0; n < 2; n++) begin
      if (n < int'(pushes)) begin
        for (int i = HISTORY - 1; i > 0; i--) begin
          next[i] = next[i-1];
        end
        next[0] = AGE_W'(1);
      end
    end
    return next;
  endfunction

  // a port's two channels together: k + 2 consecutive requests span at least 10k cycles
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic     express;
    logic     preemptable;
    history_t port_history;
    history_t express_history;
    history_t preempt_history;

    assign express = queue_push[2*p];
    assign preemptable = queue_push[2*p+1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_history <= {HISTORY{AGE_MAX}};
        express_history <= {HISTORY{AGE_MAX}};
        preempt_history <= {HISTORY{AGE_MAX}};
      end else begin
        port_history <= aged(port_history, 2'(express) + 2'(preemptable));
        express_history <= aged(express_history, {1'b0, express});
        preempt_history <= aged(preempt_history, {1'b0, preemptable});
      end
    end

    // a second request in the same cycle sees the first at distance 0
    port_third_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        (express || preemptable) |->
        port_history[1] >= AGE_W'(SPACING)
        && (!(express && preemptable) || port_history[0] >= AGE_W'(SPACING)))
    else $error("port %0d: three requests within %0d cycles", p, SPACING);

    port_fourth_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        (express || preemptable) |->
        port_history[2] >= AGE_W'(2 * SPACING)
        && (!(express && preemptable) || port_history[1] >= AGE_W'(2 * SPACING)))
    else $error("port %0d: four requests within %0d cycles", p, 2 * SPACING);

    express_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        express |-> express_history[0] >= AGE_W'(SPACING))
    else $error("channel %0d: requests %0d cycles apart", 2 * p, express_history[0]);

    preempt_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        preemptable |-> preempt_history[0] >= AGE_W'(PREEMPT_SPAN_2)
        && preempt_history[1] >= AGE_W'(PREEMPT_SPAN_3)
        && preempt_history[2] >= AGE_W'(PREEMPT_SPAN_4))
    else
      $error(
          "channel %0d: requests %0d, %0d and %0d cycles before",
          2 * p + 1,
          preempt_history[0],
          preempt_history[1],
          preempt_history[2]
      );
  end

  // host
  history_t host_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_history <= {HISTORY{AGE_MAX}};
    end else begin
      host_history <= aged(host_history, {1'b0, queue_push[HOST_CHANNEL]});
    end
  end

  host_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push[HOST_CHANNEL] |-> host_history[0] >= AGE_W'(SPACING))
  else $error("host: requests %0d cycles apart", host_history[0]);

endmodule
