module nt_egress_defer_arb #(
    parameter int NUM_READERS = 17,
    localparam int INDEX_W = $clog2(NUM_READERS),
    localparam int LEVELS = $clog2(NUM_READERS),
    localparam int LEAVES = 1 << LEVELS
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   slot,
    input  logic [NUM_READERS-1:0] asking,
    output logic [NUM_READERS-1:0] grant,
    output logic                   hold_discard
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

  // tree over {asking, after the last}, carrying the channel index
  logic               node_valid[2*LEAVES-1];
  logic               node_after[2*LEAVES-1];
  logic [INDEX_W-1:0] node_index[2*LEAVES-1];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < NUM_READERS) begin : g_used
      assign node_valid[LEAVES-1+leaf] = asking[leaf];
      assign node_after[LEAVES-1+leaf] = after_last[leaf];
      assign node_index[LEAVES-1+leaf] = INDEX_W'(leaf);
    end else begin : g_pad
      assign node_valid[LEAVES-1+leaf] = 1'b0;
      assign node_after[LEAVES-1+leaf] = 1'b0;
      assign node_index[LEAVES-1+leaf] = '0;
    end
  end

  for (genvar node = 0; node < LEAVES - 1; node++) begin : g_node
    logic take_right;
    assign take_right = node_valid[2*node+2]
        && (!node_valid[2*node+1] || (node_after[2*node+2] && !node_after[2*node+1]));
    assign node_valid[node] = node_valid[2*node+1] || node_valid[2*node+2];
    assign node_after[node] = take_right ? node_after[2*node+2] : node_after[2*node+1];
    assign node_index[node] = take_right ? node_index[2*node+2] : node_index[2*node+1];
  end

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
