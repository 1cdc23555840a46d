module nt_ingress_arb
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input  logic          clk,
    input  logic          rst_n,
           nt_req_if.sink req,
    output logic          pick_valid,
    output ingress_req_t  pick_req
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;

  typedef enum logic [1:0] {
    RANK_OTHER   = 2'd0,
    RANK_EXPRESS = 2'd1,
    RANK_AGED    = 2'd2
  } rank_e;

  logic  [NUM_CHANNELS-1:0]                   pick;
  logic  [   ARRIVAL_W-1:0]                   cycle_count;
  logic  [NUM_CHANNELS-1:0]                   valid;
  logic  [NUM_CHANNELS-1:0][   ARRIVAL_W-1:0] arrival;
  logic  [NUM_CHANNELS-1:0][   ARRIVAL_W-1:0] age;
  logic  [NUM_CHANNELS-1:0]                   wrapped;
  rank_e [NUM_CHANNELS-1:0]                   rank;
  logic  [NUM_CHANNELS-1:0][NUM_CHANNELS-1:0] beats;

  // cycle counter, zero in the first cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  // age class of every channel
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      valid[channel]   = req.valid[channel];
      arrival[channel] = req.req[channel].arrival;
      age[channel]     = cycle_count - arrival[channel];
      wrapped[channel] = arrival[channel] > cycle_count;
      if (age[channel] >= ARRIVAL_W'(ARB_AGE_LIMIT)) begin
        rank[channel] = RANK_AGED;
      end else if (channel < HOST_CHANNEL && channel % 2 == 0) begin
        rank[channel] = RANK_EXPRESS;
      end else begin
        rank[channel] = RANK_OTHER;
      end
    end
  end

  // pairwise order: rank, then age, then the lower channel
  // An arrival above the counter was made before the counter wrapped, so it is the older one;
  // comparing arrivals this way avoids a subtraction ahead of every comparator.
  always_comb begin
    for (int i = 0; i < NUM_CHANNELS; i++) begin
      for (int j = 0; j < NUM_CHANNELS; j++) begin
        logic older;
        logic same;
        older = (wrapped[i] != wrapped[j]) ? wrapped[i] : (arrival[i] < arrival[j]);
        same  = arrival[i] == arrival[j];
        if (i == j) begin
          beats[i][j] = 1'b1;
        end else if (rank[i] != rank[j]) begin
          beats[i][j] = rank[i] > rank[j];
        end else begin
          beats[i][j] = older || (same && i < j);
        end
      end
    end
  end

  // one-hot pick
  always_comb begin
    for (int i = 0; i < NUM_CHANNELS; i++) begin
      pick[i] = valid[i];
      for (int j = 0; j < NUM_CHANNELS; j++) begin
        if (j != i) begin
          pick[i] = pick[i] && (!valid[j] || beats[i][j]);
        end
      end
    end
  end

  assign pick_valid = |valid;
  assign req.ready  = pick;

  always_comb begin
    pick_req = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pick_req = pick_req | ({$bits(ingress_req_t) {pick[channel]}} & req.req[channel]);
    end
  end

endmodule
