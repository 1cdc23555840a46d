module nt_ingress_arb_formal
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_CHANNELS-1:0]                valid,
    input logic [NUM_CHANNELS-1:0][ARRIVAL_W-1:0] arrival
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  nt_req_if #(.N(NUM_CHANNELS)) req ();

  logic         pick_valid;
  ingress_req_t pick_req;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    always_comb begin
      req.req[c] = '0;
      req.req[c].channel = CHANNEL_W'(c);
      req.req[c].arrival = arrival[c];
    end

    assign req.valid[c] = valid[c];
  end

  nt_ingress_arb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .pick_valid(pick_valid),
      .pick_req  (pick_req)
  );

  // ages against the arbiter's own cycle counter
  logic [ARRIVAL_W-1:0] cycle_count;

  assign cycle_count = u_arb.cycle_count;

  // reference order: aged, then express, then the rest; older first; lower channel first
  logic [NUM_CHANNELS-1:0][ARRIVAL_W-1:0] age;
  logic [NUM_CHANNELS-1:0][1:0]           rank;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      age[c] = cycle_count - arrival[c];
      if (age[c] >= ARRIVAL_W'(ARB_AGE_LIMIT)) begin
        rank[c] = 2'd2;
      end else if (c != HOST_CHANNEL && c % 2 == 0) begin
        rank[c] = 2'd1;
      end else begin
        rank[c] = 2'd0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (pick_valid == (valid != '0));
      assert ((req.ready & (req.ready - 1'b1)) == '0);
      assert ((req.ready & ~valid) == '0);
      assert ((valid == '0) || (req.ready != '0));
      for (int i = 0; i < NUM_CHANNELS; i++) begin
        if (req.ready[i]) begin
          assert (pick_req.channel == CHANNEL_W'(i));
          assert (pick_req.arrival == arrival[i]);
        end
        for (int j = 0; j < NUM_CHANNELS; j++) begin
          if (req.ready[i] && valid[j] && j != i) begin
            assert (rank[i] > rank[j] ||
                    (rank[i] == rank[j] && (age[i] > age[j] || (age[i] == age[j] && i < j))));
          end
        end
      end
    end
  end

endmodule
