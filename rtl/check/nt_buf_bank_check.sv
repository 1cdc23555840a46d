module nt_buf_bank_check #(
    parameter int NUM_CHANNELS = 17,
    localparam int WAIT_W = $clog2(NUM_CHANNELS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CHANNELS-1:0] write_req,
    input logic [NUM_CHANNELS-1:0] write_grant
);

  // cycles each channel has offered a cell without a grant
  logic [NUM_CHANNELS-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (write_req[c] && !write_grant[c]) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end else begin
          wait_q[c] <= '0;
        end
      end
    end
  end

  one_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_grant));

  grant_was_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (write_grant & ~write_req) == '0);

  offer_granted :
  assert property (@(posedge clk) disable iff (!rst_n) write_req != '0 |-> write_grant != '0);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    offer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_req[c] && !write_grant[c] |=> write_req[c])
    else $error("channel %0d withdrew a cell offer before its grant", c);

    grant_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[c] <= WAIT_W'(NUM_CHANNELS - 1))
    else $error("channel %0d waited over %0d cycles for a bank write", c, NUM_CHANNELS - 1);
  end

endmodule
