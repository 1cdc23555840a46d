module nt_egress_bank_arb
  import nt_pkg::*;
#(
    parameter int NUM_READERS = 17,
    parameter int KEY_W = 8,
    parameter int SERVED_W = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               enable,
    input  logic  [NUM_READERS-1:0]            req_valid,
    input  cell_t [NUM_READERS-1:0]            req_cell,
    input  logic  [NUM_READERS-1:0][KEY_W-1:0] req_key,
    input  logic  [NUM_READERS-1:0][      3:0] req_copies,
    input  logic  [NUM_READERS-1:0]            req_discard,
    input  logic                               hold_discard,
    output logic  [NUM_READERS-1:0]            grant,
    output logic                               bank_valid,
    output cell_t                              bank_cell,
    output logic  [            3:0]            bank_copies,
    output logic  [   SERVED_W-1:0]            bank_served,
    output logic  [NUM_READERS-1:0]            rsp_hit
);

  localparam int LEVELS = $clog2(NUM_READERS);
  localparam int LEAVES = 1 << LEVELS;

  // a discard read waits while a deferred count of the bank waits
  logic [NUM_READERS-1:0] eligible;

  assign eligible = req_valid & ~(req_discard & {NUM_READERS{hold_discard}});

  // minimum tree over {valid, key} carrying the cell and copies; the lower index wins a tie
  logic              node_valid [2*LEAVES-1];
  logic  [KEY_W-1:0] node_key   [2*LEAVES-1];
  cell_t             node_cell  [2*LEAVES-1];
  logic  [      3:0] node_copies[2*LEAVES-1];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < NUM_READERS) begin : g_used
      assign node_valid[LEAVES-1+leaf] = eligible[leaf] && enable;
      assign node_key[LEAVES-1+leaf] = req_key[leaf];
      assign node_cell[LEAVES-1+leaf] = req_cell[leaf];
      assign node_copies[LEAVES-1+leaf] = req_copies[leaf];
    end else begin : g_pad
      assign node_valid[LEAVES-1+leaf] = 1'b0;
      assign node_key[LEAVES-1+leaf] = '1;
      assign node_cell[LEAVES-1+leaf] = '0;
      assign node_copies[LEAVES-1+leaf] = '0;
    end
  end

  for (genvar node = 0; node < LEAVES - 1; node++) begin : g_node
    logic take_right;
    assign take_right = node_valid[2*node+2]
        && (!node_valid[2*node+1] || node_key[2*node+2] < node_key[2*node+1]);
    assign node_valid[node] = node_valid[2*node+1] || node_valid[2*node+2];
    assign node_key[node] = take_right ? node_key[2*node+2] : node_key[2*node+1];
    assign node_cell[node] = take_right ? node_cell[2*node+2] : node_cell[2*node+1];
    assign node_copies[node] = take_right ? node_copies[2*node+2] : node_copies[2*node+1];
  end

  // one read serves every reader asking for the winner's cell
  cell_t win_cell;

  assign win_cell = node_cell[0];

  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      grant[r] = node_valid[0] && eligible[r] && req_cell[r] == win_cell;
    end
  end

  // served readers ride along with the read until its response
  localparam int HIT_DELAY = BANK_READ_LATENCY + 1;

  logic [NUM_READERS-1:0] served_pipe[HIT_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
      for (int s = 0; s < HIT_DELAY; s++) begin
        served_pipe[s] <= '0;
      end
    end else begin
      bank_valid <= node_valid[0];
      served_pipe[0] <= grant;
      for (int s = 1; s < HIT_DELAY; s++) begin
        served_pipe[s] <= served_pipe[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (node_valid[0]) begin
      bank_cell   <= win_cell;
      bank_copies <= node_copies[0];
    end
  end

  assign rsp_hit = served_pipe[HIT_DELAY-1];

  // the count of readers served is formed from the registered grants, off the arbitration path
  always_comb begin
    bank_served = '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      bank_served = bank_served + SERVED_W'(served_pipe[0][r]);
    end
  end

endmodule
