module nt_ingress_check
  import nt_pkg::*;
#(
    parameter int NUM_CHANNELS = 17,
    parameter int QUEUE_DEPTH = 2,
    localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic         [NUM_CHANNELS-1:0]              rx_valid,
    input logic         [NUM_CHANNELS-1:0]              rx_sop,
    input logic         [NUM_CHANNELS-1:0]              rx_eop,
    input logic         [NUM_CHANNELS-1:0][        7:0] rx_keep,
    input rx_status_t   [NUM_CHANNELS-1:0]              rx_status,
    input logic         [NUM_CHANNELS-1:0]              wr_done_valid,
    input logic         [NUM_CHANNELS-1:0]              req_valid,
    input logic         [NUM_CHANNELS-1:0]              req_ready,
    input ingress_req_t [NUM_CHANNELS-1:0]              req,
    input logic         [NUM_CHANNELS-1:0]              queue_push,
    input logic         [NUM_CHANNELS-1:0]              queue_full,
    input logic         [NUM_CHANNELS-1:0][COUNT_W-1:0] queue_count,
    input logic         [   ARRIVAL_W-1:0]              cycle_count
);

  // history kept in flops: Verilator's $past and $stable inside a generate loop mixed up
  // the channels, so every look back is an explicit register
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic               in_frame;
    logic               frame_end;
    logic               request_end;
    logic               frame_end_q;
    logic         [1:0] request_end_q;
    logic               arrival_check_q;
    logic               held_q;
    ingress_req_t       req_q;

    assign frame_end   = rx_valid[c] && rx_eop[c];
    assign request_end = frame_end && makes_request(rx_status[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame <= 1'b0;
        frame_end_q <= 1'b0;
        request_end_q <= '0;
        arrival_check_q <= 1'b0;
        held_q <= 1'b0;
      end else begin
        if (rx_valid[c]) begin
          in_frame <= !rx_eop[c];
        end
        frame_end_q <= frame_end;
        request_end_q <= {request_end_q[0], request_end};
        arrival_check_q <= queue_push[c] && !req_valid[c];
        held_q <= req_valid[c] && !req_ready[c];
      end
    end

    always_ff @(posedge clk) begin
      req_q <= req[c];
    end

    // receive stream
    sop_outside_frame :
    assert property (@(posedge clk) disable iff (!rst_n) rx_valid[c] && rx_sop[c] |-> !in_frame)
    else $error("channel %0d: sop inside a frame", c);

    beat_inside_frame :
    assert property (@(posedge clk) disable iff (!rst_n) rx_valid[c] && !rx_sop[c] |-> in_frame)
    else $error("channel %0d: beat outside a frame", c);

    keep_full_before_eop :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_valid[c] && !rx_eop[c] |-> rx_keep[c] == '1)
    else $error("channel %0d: partial keep before eop", c);

    keep_contiguous_on_eop :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_end |-> rx_keep[c] != '0 && (rx_keep[c] & (rx_keep[c] + 8'd1)) == '0)
    else $error("channel %0d: keep %b on eop", c, rx_keep[c]);

    // frame handle from the buffer, exactly one cycle after eop
    handle_after_eop :
    assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid[c] == frame_end_q)
    else
      $error(
          "channel %0d: frame handle %0b one cycle after eop %0b", c, wr_done_valid[c], frame_end_q
      );

    // request timing
    build_after_eop :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[c] == request_end_q[0])
    else
      $error(
          "channel %0d: request build %0b one cycle after eop %0b",
          c,
          queue_push[c],
          request_end_q[0]
      );

    request_two_cycles_after_eop :
    assert property (@(posedge clk) disable iff (!rst_n) request_end_q[1] |-> req_valid[c])
    else $error("channel %0d: no request two cycles after eop", c);

    arrival_of_new_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        arrival_check_q |-> req[c].arrival == cycle_count)
    else $error("channel %0d: arrival %0d in cycle %0d", c, req[c].arrival, cycle_count);

    // request queue
    request_held :
    assert property (@(posedge clk) disable iff (!rst_n) held_q |-> req_valid[c] && req[c] == req_q)
    else $error("channel %0d: request changed before ready", c);

    queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[c] |-> !queue_full[c])
    else $error("channel %0d: request queue overflow", c);

    queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[c] <= COUNT_W'(QUEUE_DEPTH));
  end

endmodule
