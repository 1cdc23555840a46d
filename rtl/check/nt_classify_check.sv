module nt_classify_check
  import nt_pkg::*;
#(
    parameter int NUM_CHANNELS = 17
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic       [  NUM_CHANNELS-1:0]       req_ready,
    input logic                                  verdict_valid,
    input logic       [     CHANNEL_W-1:0]       verdict_channel,
    input logic                                  verdict_enqueue,
    input logic                                  admit_req_valid,
    input port_mask_t                            admit_req_dest,
    input logic                                  admit_rsp_valid,
    input port_mask_t                            admit_rsp_admit,
    input logic                                  enq_valid,
    input port_mask_t                            enq_dest,
    input logic       [               3:0]       enq_copies,
    input logic                                  tbl_req_valid,
    input logic                                  tbl_req_ready,
    input tbl_id_e                               tbl_req_table,
    input tbl_op_e                               tbl_req_op,
    input logic       [              15:0]       tbl_req_index,
    input logic       [TBL_DATA_WORDS-1:0][31:0] tbl_req_data,
    input logic                                  tbl_rsp_valid
);

  logic       [ PIPE_LATENCY-1:0]                pick_valid_q;
  logic       [ PIPE_LATENCY-1:0][CHANNEL_W-1:0] pick_channel_q;
  logic       [    CHANNEL_W-1:0]                pick_channel;
  logic       [ADMIT_LATENCY-1:0]                admit_valid_q;
  port_mask_t [ADMIT_LATENCY-1:0]                admit_dest_q;
  logic                                          command_open;

  always_comb begin
    pick_channel = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (req_ready[channel]) begin
        pick_channel = CHANNEL_W'(channel);
      end
    end
  end

  // picks and admission requests in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q  <= '0;
      admit_valid_q <= '0;
      command_open  <= 1'b0;
    end else begin
      pick_valid_q  <= {pick_valid_q[PIPE_LATENCY-2:0], |req_ready};
      admit_valid_q <= {admit_valid_q[ADMIT_LATENCY-2:0], admit_req_valid};
      if (tbl_req_valid && tbl_req_ready) begin
        command_open <= 1'b1;
      end else if (tbl_rsp_valid) begin
        command_open <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    pick_channel_q <= {pick_channel_q[PIPE_LATENCY-2:0], pick_channel};
    admit_dest_q   <= {admit_dest_q[ADMIT_LATENCY-2:0], admit_req_dest};
  end

  verdict_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid == pick_valid_q[PIPE_LATENCY-1])
  else $error("verdict not %0d cycles after its pick", PIPE_LATENCY);

  verdict_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_channel == pick_channel_q[PIPE_LATENCY-1])
  else $error("verdict for another channel than its pick");

  admit_answer_timed :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_rsp_valid == admit_valid_q[ADMIT_LATENCY-1])
  else $error("admission answer not %0d cycles after its request", ADMIT_LATENCY);

  admit_answer_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_rsp_valid |-> (admit_rsp_admit & ~admit_dest_q[ADMIT_LATENCY-1]) == '0)
  else $error("admission admitted a port that was not asked for");

  enqueue_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> enq_dest != '0)
  else $error("enqueue with an empty mask");

  enqueue_copies :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> enq_copies == 4'($countones(
      enq_dest
  )))
  else $error("descriptor copies differ from the enqueue mask");

  enqueue_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid == (verdict_valid && verdict_enqueue))
  else $error("enqueue without an enqueue verdict");

  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req_valid && !tbl_req_ready |=> tbl_req_valid &&
      $stable(
      {tbl_req_table, tbl_req_op, tbl_req_index, tbl_req_data}
  ))
  else $error("table command dropped or changed before it was taken");

  command_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_ready |-> !command_open)
  else $error("table command taken while another runs");

  command_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> command_open)
  else $error("table answer without a command");

endmodule
