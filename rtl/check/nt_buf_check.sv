module nt_buf_check
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1,
    localparam int NUM_LINES = NUM_PORTS + 1,
    localparam int BANK_CELLS = POOL_CELLS / NUM_BANKS
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic  [NUM_CHANNELS-1:0]                   eop_valid,
    input logic  [NUM_CHANNELS-1:0]                   done_valid,
    input logic  [   NUM_BANKS-1:0]                   read_valid,
    input cell_t [   NUM_BANKS-1:0]                   read_cell,
    input logic  [   NUM_BANKS-1:0]                   rsp_valid,
    input logic  [NUM_CHANNELS-1:0]                   credit_valid,
    input logic  [NUM_CHANNELS-1:0][      PORT_W-1:0] credit_port,
    input logic                                       verdict_valid,
    input logic  [   CHANNEL_W-1:0]                   verdict_channel,
    input logic  [NUM_CHANNELS-1:0]                   beat_valid,
    input logic  [NUM_CHANNELS-1:0]                   beat_sop,
    input logic  [NUM_CHANNELS-1:0]                   beat_eop,
    input rx_status_t [NUM_CHANNELS-1:0]              beat_status
);

  // the idle cycles a line keeps after an mPacket ends, before the next beat of either channel,
  // the cycles between the eops of two frames that make requests, and the beats a preemptable
  // fragment holds before an express frame can follow it
  localparam int LINE_GAP = 1;
  localparam int REQUEST_SPACING = 10;
  localparam int FRAGMENT_BEATS = 7;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    localparam int Port = (c == 2 * NUM_PORTS) ? HOST_PORT : c / 2;

    handle_after_eop :
    assert property (@(posedge clk) disable iff (!rst_n) eop_valid[c] |=> done_valid[c]);

    handle_only_after_eop :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[c] |-> $past(eop_valid[c]));

    credit_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_valid[c] |-> credit_port[c] == PORT_W'(Port));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    read_answered :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid[b] |-> ##2 rsp_valid[b]);

    answer_requested :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[b] |-> $past(read_valid[b], 2));

    read_in_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[b] |-> 32'(read_cell[b]) < BANK_CELLS);
  end

  // the arrival rules on which the write bound rests: one beat a cycle on a line, a gap before a
  // beat that follows another channel's beat or an eop, request eops apart, and no express beat
  // after a short preemptable fragment; the empty eop beat of a frame aborted in reassembly takes
  // no cell and is exempt
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    localparam int First = 2 * l;
    localparam int Inputs = (l == NUM_PORTS) ? 1 : 2;

    logic [Inputs-1:0] line_beat;
    logic [Inputs-1:0] request_eop;
    logic [Inputs-1:0] last_channel_q;
    logic last_eop_q;
    int idle_q;
    int since_request_q;

    for (genvar i = 0; i < Inputs; i++) begin : g_input
      assign line_beat[i] = beat_valid[First+i] &&
          !(beat_eop[First+i] && beat_status[First+i].err == RX_ABORT);
      assign request_eop[i] = line_beat[i] && beat_eop[First+i] &&
          makes_request(beat_status[First+i]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_request_q <= REQUEST_SPACING;
      end else if (request_eop != '0) begin
        since_request_q <= 1;
      end else if (since_request_q < REQUEST_SPACING) begin
        since_request_q <= since_request_q + 1;
      end
    end

    request_eops_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_eop != '0 |-> since_request_q >= REQUEST_SPACING)
    else $error("line %0d: request eop %0d cycles after the last", l, since_request_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_channel_q <= '0;
        last_eop_q <= 1'b1;
        idle_q <= LINE_GAP;
      end else if (line_beat != '0) begin
        last_channel_q <= line_beat;
        last_eop_q <= (beat_eop[First+:Inputs] & line_beat) != '0;
        idle_q <= 0;
      end else if (idle_q < LINE_GAP) begin
        idle_q <= idle_q + 1;
      end
    end

    one_beat_a_line :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(line_beat));

    gap_before_new_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_beat != '0 && (last_eop_q || line_beat != last_channel_q) |-> idle_q >= LINE_GAP)
    else $error("line %0d: beat after %0d idle cycles", l, idle_q);

    if (Inputs == 2) begin : g_fragment
      logic preempt_open_q;
      int   fragment_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          preempt_open_q <= 1'b0;
          fragment_q <= 0;
        end else begin
          if (beat_valid[First+1]) begin
            preempt_open_q <= !beat_eop[First+1];
          end
          if (line_beat[1]) begin
            if (beat_sop[First+1] || last_channel_q != 2'b10) begin
              fragment_q <= 1;
            end else if (fragment_q < FRAGMENT_BEATS) begin
              fragment_q <= fragment_q + 1;
            end
          end
        end
      end

      fragment_before_express :
      assert property (@(posedge clk) disable iff (!rst_n)
          line_beat[0] && preempt_open_q && last_channel_q == 2'b10 |-> fragment_q >= FRAGMENT_BEATS)
      else $error("line %0d: express beat after a fragment of %0d beats", l, fragment_q);
    end
  end

  verdict_channel_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> 32'(verdict_channel) < NUM_CHANNELS);

endmodule
