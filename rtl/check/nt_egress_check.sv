module nt_egress_check
  import nt_pkg::*;
#(
    parameter int NUM_CHANNELS = 17,
    parameter int NUM_PORTS = 8
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic       [NUM_CHANNELS-1:0]                    tx_valid,
    input logic       [NUM_CHANNELS-1:0]                    tx_ready,
    input logic       [NUM_CHANNELS-1:0]                    tx_start_ok,
    input logic       [NUM_CHANNELS-1:0][             63:0] tx_data,
    input logic       [NUM_CHANNELS-1:0][              7:0] tx_keep,
    input logic       [NUM_CHANNELS-1:0]                    tx_sop,
    input logic       [NUM_CHANNELS-1:0]                    tx_eop,
    input logic       [NUM_CHANNELS-1:0]                    tx_err,
    input tx_meta_t   [NUM_CHANNELS-1:0]                    tx_meta,
    input logic       [NUM_CHANNELS-1:0]                    credit_valid,
    input logic       [NUM_CHANNELS-1:0][       PORT_W-1:0] credit_port,
    input logic       [NUM_CHANNELS-1:0][FRAME_CELLS_W-1:0] credit_cells,
    input logic                                             enq_valid,
    input port_mask_t                                       enq_dest,
    input port_mask_t                                       desc_avail
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int MAX_CELLS = MAX_FRAME_LIMIT / CELL_BYTES;
  localparam port_mask_t PORTS_PRESENT = port_mask_t'((1 << HOST_PORT) | ((1 << NUM_PORTS) - 1));

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_channel
    localparam int DEST = (r == HOST_CHANNEL) ? HOST_PORT : r / 2;

    logic in_frame;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame <= 1'b0;
      end else if (tx_valid[r] && tx_ready[r]) begin
        in_frame <= !tx_eop[r];
      end
    end

    // A beat is held until taken. A sop beat offered without its start permit is either held or
    // withdrawn whole, since its frame goes back to its queue.
    logic withdrawable;

    assign withdrawable = tx_sop[r] && !tx_start_ok[r];

    sop_held_or_withdrawn :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[r] && !tx_ready[r] && withdrawable |=> !tx_valid[r] || (tx_sop[r] && $stable(
        tx_data[r]
    ) && $stable(
        tx_meta[r]
    )))
    else $error("channel %0d: sop beat changed before it was taken or withdrawn", r);

    beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[r] && !tx_ready[r] && !withdrawable |=> tx_valid[r] && $stable(
        tx_data[r]
    ) && $stable(
        tx_keep[r]
    ) && $stable(
        tx_sop[r]
    ) && $stable(
        tx_eop[r]
    ) && $stable(
        tx_meta[r]
    ))
    else $error("channel %0d: beat changed before it was taken", r);

    sop_starts_frame :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid[r] |-> tx_sop[r] == !in_frame)
    else $error("channel %0d: sop out of place", r);

    keep_full_before_eop :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[r] && !tx_eop[r] |-> tx_keep[r] == 8'hFF)
    else $error("channel %0d: partial keep before eop", r);

    keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[r] && tx_eop[r] |-> tx_keep[r] != '0 && ((tx_keep[r] + 8'd1) & tx_keep[r]) == '0)
    else $error("channel %0d: eop keep %b", r, tx_keep[r]);

    no_error_beat :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid[r] |-> !tx_err[r])
    else $error("channel %0d: beat with err", r);

    sop_length_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[r] && tx_sop[r] |-> tx_meta[r].length >= LEN_W'(MIN_FRAME - FCS_BYTES - 4 - 6)
        && tx_meta[r].length <= LEN_W'(MAX_FRAME_LIMIT + 6))
    else $error("channel %0d: frame length %0d", r, tx_meta[r].length);

    credit_to_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_valid[r] |-> credit_port[r] == PORT_W'(DEST)
        && credit_cells[r] != '0 && credit_cells[r] <= FRAME_CELLS_W'(MAX_CELLS))
    else $error("channel %0d: credit port %0d cells %0d", r, credit_port[r], credit_cells[r]);
  end

  enqueue_to_existing_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> (enq_dest & ~PORTS_PRESENT) == '0)
  else $error("enqueue to port mask %b", enq_dest);

  absent_port_never_available :
  assert property (@(posedge clk) disable iff (!rst_n) (desc_avail & ~PORTS_PRESENT) == '0);

endmodule
