module nt_egress_defer_arb
  import nt_pkg::*;
#(
    parameter int NUM_READERS = 17,
    localparam int INDEX_W = $clog2(NUM_READERS),
    localparam int LEVELS = $clog2(NUM_READERS),
    localparam int LEAVES = 1 << LEVELS
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   slot,
    input  logic  [NUM_READERS-1:0]      asking,
    input  cell_t [NUM_READERS-1:0]      head_cell,
    input  logic  [NUM_READERS-1:0][3:0] head_copies,
    output logic  [NUM_READERS-1:0]      grant,
    output logic                         count_valid,
    output cell_t                        count_cell,
    output logic  [            3:0]      count_copies,
    output logic                         hold_discard
);

  // channels by turns: those after the one served last come first, the lower first
  logic [NUM_READERS-1:0] served_last;
  logic [NUM_READERS-1:0] after_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_last <= '0;
    end else if (grant != '0) begin
      served_last <= grant;
    end
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int r = 0; r < NUM_READERS; r++) begin
      after_last[r] = seen;
      seen = seen || served_last[r];
    end
  end

  // Tree over {asking, after the last}, carrying the channel index, its cell and its copies, so
  // the count RAM's read takes the winner from the root with no select behind the tree.
  logic               node_valid [2*LEAVES-1];
  logic               node_after [2*LEAVES-1];
  logic [INDEX_W-1:0] node_index [2*LEAVES-1];
  cell_t              node_cell  [2*LEAVES-1];
  logic [        3:0] node_copies[2*LEAVES-1];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < NUM_READERS) begin : g_used
      assign node_valid[LEAVES-1+leaf] = asking[leaf];
      assign node_after[LEAVES-1+leaf] = after_last[leaf];
      assign node_index[LEAVES-1+leaf] = INDEX_W'(leaf);
      assign node_cell[LEAVES-1+leaf] = head_cell[leaf];
      assign node_copies[LEAVES-1+leaf] = head_copies[leaf];
    end else begin : g_pad
      assign node_valid[LEAVES-1+leaf] = 1'b0;
      assign node_after[LEAVES-1+leaf] = 1'b0;
      assign node_index[LEAVES-1+leaf] = '0;
      assign node_cell[LEAVES-1+leaf] = '0;
      assign node_copies[LEAVES-1+leaf] = '0;
    end
  end

  for (genvar node = 0; node < LEAVES - 1; node++) begin : g_node
    logic take_right;
    assign take_right = node_valid[2*node+2]
        && (!node_valid[2*node+1] || (node_after[2*node+2] && !node_after[2*node+1]));
    assign node_valid[node] = node_valid[2*node+1] || node_valid[2*node+2];
    assign node_after[node] = take_right ? node_after[2*node+2] : node_after[2*node+1];
    assign node_index[node] = take_right ? node_index[2*node+2] : node_index[2*node+1];
    assign node_cell[node] = take_right ? node_cell[2*node+2] : node_cell[2*node+1];
    assign node_copies[node] = take_right ? node_copies[2*node+2] : node_copies[2*node+1];
  end

  assign count_valid = slot && node_valid[0];
  assign count_cell = node_cell[0];
  assign count_copies = node_copies[0];

  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      grant[r] = slot && node_valid[0] && node_index[0] == INDEX_W'(r);
    end
  end

  // A discard read counts at its read and a discard walk reads as fast as the bank allows, so no
  // discard is granted in the cycle after one in which a deferred count was left waiting.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_discard <= 1'b0;
    end else begin
      hold_discard <= (asking & ~grant) != '0;
    end
  end

endmodule
