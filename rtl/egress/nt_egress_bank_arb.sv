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

  // a discard read waits while a deferred count of the bank waits
  logic [NUM_READERS-1:0] eligible;
  logic [NUM_READERS-1:0] request;

  assign eligible = req_valid & ~(req_discard & {NUM_READERS{hold_discard}});
  assign request  = eligible & {NUM_READERS{enable}};

  // The least key wins and the lower index wins a tie. Every pair of keys is compared at once and the
  // winner is taken one-hot, so a key passes a single comparator on its way to a grant.
  logic [NUM_READERS-1:0] beats[NUM_READERS];
  logic [NUM_READERS-1:0] same_cell[NUM_READERS];

  for (genvar first = 0; first < NUM_READERS; first++) begin : g_first
    assign beats[first][first] = 1'b1;
    assign same_cell[first][first] = 1'b1;

    for (genvar second = first + 1; second < NUM_READERS; second++) begin : g_second
      logic first_ahead;
      logic cell_match;

      assign first_ahead = req_key[first] <= req_key[second];
      assign beats[first][second] = first_ahead;
      assign beats[second][first] = !first_ahead;

      assign cell_match = req_cell[first] == req_cell[second];
      assign same_cell[first][second] = cell_match;
      assign same_cell[second][first] = cell_match;
    end
  end

  logic [NUM_READERS-1:0] winner;

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_winner
    assign winner[r] = request[r] && &(beats[r] | ~request);
  end

  // one read serves every reader asking for the winner's cell
  cell_t       win_cell;
  logic  [3:0] win_copies;

  always_comb begin
    win_cell   = '0;
    win_copies = '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      win_cell   = win_cell | (req_cell[r] & {CELL_W{winner[r]}});
      win_copies = win_copies | (req_copies[r] & {4{winner[r]}});
    end
  end

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_grant
    assign grant[r] = eligible[r] && |(winner & same_cell[r]);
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
      bank_valid <= |request;
      served_pipe[0] <= grant;
      for (int s = 1; s < HIT_DELAY; s++) begin
        served_pipe[s] <= served_pipe[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|request) begin
      bank_cell   <= win_cell;
      bank_copies <= win_copies;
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
