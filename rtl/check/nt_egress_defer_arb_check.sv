module nt_egress_defer_arb_check
  import nt_pkg::*;
#(
    parameter int NUM_READERS = 17,
    localparam int WAIT_W = $clog2(NUM_READERS + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   slot,
    input logic  [NUM_READERS-1:0] asking,
    input logic  [NUM_READERS-1:0] grant,
    input cell_t [NUM_READERS-1:0] head_cell,
    input logic                    count_valid,
    input cell_t                   count_cell
);

  cell_t granted_cell;

  always_comb begin
    granted_cell = '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (grant[r]) granted_cell = head_cell[r];
    end
  end

  count_is_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid == (grant != '0) && (!count_valid || count_cell == granted_cell))
  else $error("deferred count at the root differs from the granted channel's");

  one_count_a_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(grant) && (grant & ~asking) == '0 && (grant == '0 || slot))
  else $error("deferred count granted outside a free slot or its request");

  no_slot_left_idle :
  assert property (@(posedge clk) disable iff (!rst_n) slot && asking != '0 |-> grant != '0)
  else $error("free count slot left idle while a deferred count waits");

  // By turns, a waiting channel is passed at most once by every other channel, so it is served
  // within NUM_READERS free slots of its bank.
  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader
    logic [WAIT_W-1:0] slots_passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !asking[r] || grant[r]) begin
        slots_passed <= '0;
      end else if (slot) begin
        slots_passed <= slots_passed + 1'b1;
      end
    end

    served_by_turns :
    assert property (@(posedge clk) disable iff (!rst_n)
        asking[r] |-> slots_passed < WAIT_W'(NUM_READERS - 1) || grant[r] || !slot)
    else $error("channel %0d passed over in %0d free count slots", r, slots_passed);
  end

endmodule
