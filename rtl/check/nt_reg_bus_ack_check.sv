module nt_reg_bus_ack_check (
    input logic        clk,
    input logic        rst_n,
    input logic        wr_valid,
    input logic        wr_hold,
    input logic        wr_done,
    input logic        wr_ack,
    input logic        wr_err,
    input logic        rd_valid,
    input logic        rd_ack,
    input logic        rd_err,
    input logic [31:0] rd_data
);

  // a write waiting for wr_done
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (wr_valid && wr_hold) begin
      held <= 1'b1;
    end else if (wr_done) begin
      held <= 1'b0;
    end
  end

  // requests
  no_write_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> !wr_valid)
  else $error("register write presented while a held write waits");

  done_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> held)
  else $error("write done without a held write");

  // answers
  write_answered :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid && !wr_hold) || wr_done |=> wr_ack)
  else $error("register write not answered in the next cycle");

  write_ack_only_for_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((wr_valid && !wr_hold) || wr_done) |=> !wr_ack)
  else $error("register write answered without a request");

  // checked through reset, so an answer held by reset shows
  no_answer_after_reset :
  assert property (@(posedge clk) !rst_n |=> !wr_ack && !rd_ack)
  else $error("register bus answer in the cycle after reset");

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |=> rd_ack)
  else $error("register read not answered in the next cycle");

  read_ack_only_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_valid |=> !rd_ack)
  else $error("register read answered without a request");

  write_error_only_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) wr_err |-> wr_ack)
  else $error("register write error outside an answer");

  read_error_only_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rd_err |-> rd_ack)
  else $error("register read error outside an answer");

  data_only_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_ack && !rd_err) |-> rd_data == '0)
  else $error("register read data outside a mapped answer");

endmodule
