module nt_egress_read_check
  import nt_pkg::*;
#(
    parameter int NUM_READERS = 17,
    parameter int KEY_W = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic  [NUM_READERS-1:0]            req_valid,
    input cell_t [NUM_READERS-1:0]            req_cell,
    input logic  [NUM_READERS-1:0][KEY_W-1:0] req_key,
    input logic  [NUM_READERS-1:0]            grant,
    input logic                               enable,
    input logic  [NUM_READERS-1:0]            req_discard,
    input logic                               hold_discard,
    input logic                               bank_valid,
    input cell_t                              bank_cell
);

  // a discard read waits while a deferred count of the bank waits
  logic [NUM_READERS-1:0] eligible;

  assign eligible = req_valid & ~(req_discard & {NUM_READERS{hold_discard}});

  // one cell a bank a cycle: every reader served asks for the same cell
  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader
    grant_only_on_request :
    assert property (@(posedge clk) disable iff (!rst_n) grant[r] |-> req_valid[r] && enable)
    else $error("reader %0d granted without a request", r);

    discard_after_deferred_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[r] && req_discard[r] |-> !hold_discard)
    else $error("reader %0d granted a discard read while a deferred count waited", r);

    one_cell_a_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[r] |=> bank_valid && bank_cell == $past(
        req_cell[r]
    ))
    else $error("reader %0d served a cell other than the bank read", r);
  end

  // the read goes to the most urgent request; others asking for that cell ride along
  logic [KEY_W-1:0] min_request_key;
  logic [KEY_W-1:0] min_grant_key;

  always_comb begin
    min_request_key = '1;
    min_grant_key   = '1;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (eligible[r] && req_key[r] < min_request_key) min_request_key = req_key[r];
      if (grant[r] && req_key[r] < min_grant_key) min_grant_key = req_key[r];
    end
  end

  most_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant != '0 |-> min_grant_key == min_request_key)
  else $error("a more urgent request was passed over");

  work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) enable && eligible != '0 |-> grant != '0)
  else $error("requests waiting on an idle bank");

endmodule
