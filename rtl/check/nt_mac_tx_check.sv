module nt_mac_tx_check
  import nt_pkg::*;
  import nt_mm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic        ready,
    input logic [63:0] data,
    input logic [ 7:0] keep,
    input logic        sop,
    input logic        eop,
    input logic        err,
    input logic        start_ok,
    input logic [ 8:0] line_lane0,
    input logic [ 8:0] line_lane4,
    input logic        on_line,
    input logic        hold,
    input logic        start_request,
    input logic        busy
);

  logic in_frame;
  logic line_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (valid && ready) begin
      in_frame <= !eop;
    end
  end

  // lanes as {control, character}
  assign line_start = line_lane0 == {1'b1, CHAR_START} || line_lane4 == {1'b1, CHAR_START};

  // the source side of the stream, where a sop beat offered without its start permit can be
  // withdrawn whole
  valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && !(sop && !start_ok) |=> valid && $stable(
      data
  ) && $stable(
      keep
  ) && $stable(
      sop
  ) && $stable(
      eop
  ) && $stable(
      err
  ));

  no_beat_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) valid && ready && !in_frame |-> sop);

  no_sop_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) valid && ready && in_frame |-> !sop);

  keep_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !eop |-> keep == 8'hFF);

  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && eop |-> keep != 8'h00 && ((keep + 8'd1) & keep) == 8'h00);

  // the MAC side
  start_after_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && ready && sop |-> ##[1:4] line_start);

  start_on_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_start |-> on_line);

  no_start_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold && start_request |=> !busy);

endmodule
