module nt_buf_check
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1,
    localparam int BANK_CELLS = TOTAL_CELLS / NUM_BANKS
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
    input logic  [   NUM_BANKS-1:0][NUM_CHANNELS-1:0] write_grant,
    input logic  [NUM_CHANNELS-1:0]                   head_valid,
    input logic  [NUM_CHANNELS-1:0][      BANK_W-1:0] head_bank,
    input logic  [NUM_CHANNELS-1:0]                   next_valid,
    input logic  [NUM_CHANNELS-1:0][      BANK_W-1:0] next_bank
);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    localparam int Port = (c == 2 * NUM_PORTS) ? HOST_PORT : c / 2;

    handle_after_eop :
    assert property (@(posedge clk) disable iff (!rst_n) eop_valid[c] |=> done_valid[c]);

    handle_only_after_eop :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[c] |-> $past(eop_valid[c]));

    // a channel offers at most one cell to a bank
    next_to_other_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        next_valid[c] |-> head_valid[c] && next_bank[c] != head_bank[c]);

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

    one_write_a_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_grant[b]));
  end

  verdict_channel_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> 32'(verdict_channel) < NUM_CHANNELS);

endmodule
