module nt_tc_patch_check
  import nt_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    in_ready,
    input logic             [63:0] in_data,
    input logic             [ 7:0] in_keep,
    input logic                    in_sop,
    input logic                    in_eop,
    input logic                    in_err,
    input logic                    in_event,
    input logic                    in_no_edit,
    input logic        [LEN_W-1:0] in_ptp_offset,
    input logic        [LEN_W-1:0] in_length,
    input logic                    out_valid,
    input logic                    out_ready,
    input logic             [63:0] out_data,
    input logic             [ 7:0] out_keep,
    input logic                    out_sop,
    input logic                    out_eop,
    input logic                    out_err,
    input logic                    mac_start,
    input logic                    hold_valid,
    input logic                    plan_active,
    input logic                    no_update
);

  localparam int POS_W = 17;

  logic             in_take;
  logic             out_take;
  logic             in_frame;
  logic             out_frame;

  // copy of the beat inside the stage and where it sits in its frame
  logic      [63:0] copy_data;
  logic      [ 7:0] copy_keep;
  logic             copy_sop;
  logic             copy_eop;
  logic             copy_err;
  logic [POS_W-1:0] copy_pos;
  logic [POS_W-1:0] next_pos;

  // octets that may change in the frame being read in
  logic             frame_edit;
  logic [POS_W-1:0] ptp_pos;
  logic      [15:0] message_length;
  logic             length_known;
  logic [POS_W-1:0] length_pos;
  logic      [ 7:0] may_change;

  assign in_take = in_valid && in_ready;
  assign out_take = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame  <= 1'b0;
      out_frame <= 1'b0;
    end else begin
      if (in_take) begin
        in_frame <= !in_eop;
      end
      if (out_take) begin
        out_frame <= !out_eop;
      end
    end
  end

  assign next_pos = in_sop ? '0 : copy_pos + POS_W'(8);
  assign length_pos = ptp_pos + POS_W'(2);

  always_ff @(posedge clk) begin
    if (in_take) begin
      copy_data <= in_data;
      copy_keep <= in_keep;
      copy_sop  <= in_sop;
      copy_eop  <= in_eop;
      copy_err  <= in_err;
      copy_pos  <= next_pos;
      if (in_sop) begin
        frame_edit <= in_event && !in_no_edit
            && (LEN_W + 1)'(in_length) >= (LEN_W + 1)'(in_ptp_offset) + (LEN_W + 1)'(16);
        ptp_pos <= POS_W'(in_ptp_offset);
        message_length <= '0;
        length_known <= 1'b0;
      end else begin
        for (int lane = 0; lane < 8; lane++) begin
          if (next_pos + POS_W'(lane) == length_pos) begin
            message_length[15:8] <= in_data[8*lane+:8];
          end
          if (next_pos + POS_W'(lane) == length_pos + POS_W'(1)) begin
            message_length[7:0] <= in_data[8*lane+:8];
            length_known <= 1'b1;
          end
        end
      end
    end
  end

  // the correction field, the UDP checksum and the trailer
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      logic [POS_W-1:0] pos;
      pos = copy_pos + POS_W'(lane);
      may_change[lane] = frame_edit && (
          (pos >= ptp_pos + POS_W'(8) && pos < ptp_pos + POS_W'(16))
          || (pos + POS_W'(2) >= ptp_pos && pos < ptp_pos)
          || (length_known && pos >= ptp_pos + POS_W'(message_length)
              && pos < ptp_pos + POS_W'(message_length) + POS_W'(2)));
    end
  end

  // handshakes
  one_beat_inside :
  assert property (@(posedge clk) disable iff (!rst_n) in_take && hold_valid |-> out_take);

  no_beat_around_stage :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> hold_valid);

  sop_enters_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_take && in_sop |-> mac_start);

  no_beat_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) in_take && !in_frame |-> in_sop);

  out_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && hold_valid |=> out_valid && $stable(out_data)
      && $stable(out_keep) && $stable(out_sop) && $stable(out_eop));

  // beats leave as they came, apart from the octets the correction may change
  marks_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> out_keep == copy_keep && out_sop == copy_sop && out_eop == copy_eop
      && out_err == copy_err);

  frame_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> out_sop == !out_frame);

  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    octet_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_take && !may_change[lane] |-> out_data[8*lane+:8] == copy_data[8*lane+:8]);
  end

  // the frame plan lives from the start to the eop beat taken by the MAC
  plan_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) plan_active |-> hold_valid || out_frame);

  no_update_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) no_update |-> $past(in_take && in_sop));

endmodule
