module nt_stream_gate_check
  import nt_pkg::*;
  import nt_filter_gate_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clearing,
    input ptp_time_t          now,
    input logic               jump,
    input logic [EPOCH_W-1:0] epoch,
    // the visit's written state
    input logic               write,
    input logic               run,
    input ptp_time_t          next_change,
    input logic               pend,
    input logic               swap_known,
    input ptp_time_t          swap_time,
    input logic               restart,
    input logic               placing,
    input ptp_time_t          place_time,
    input logic [EPOCH_W-1:0] record_epoch,
    input ptp_time_t [GATE_CHANGES-1:0] changes,
    // command requests
    input logic               mail_valid,
    input gate_mail_t         mail,
    input logic               mail_taken
);

  // a list being placed must reach its placement time with a visit to spare
  localparam logic [31:0] PLACE_MARGIN_NS = 32'd200;

  logic      ascending;
  ptp_time_t place_limit;

  // The engine takes the time a cycle after the unit's input, so a write is checked in the next
  // cycle, against the time of its own cycle.
  assign place_limit = time_add(now, PLACE_MARGIN_NS);

  always_comb begin
    ascending = 1'b1;
    for (int change = 0; change < GATE_CHANGES - 1; change++) begin
      if (!time_at_or_after(changes[change+1], changes[change])) begin
        ascending = 1'b0;
      end
    end
  end

  // the frame side counts change times, so they must stay in order
  change_times_ascending :
  assert property (@(posedge clk) disable iff (!rst_n) write && !clearing |-> ascending)
  else $error("gate record change times out of order");

  // a running list is ahead of the time after each visit, so no change is missed; the cycle of a
  // time change is left out, as its state was formed at the old time
  list_ahead_of_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(write && !clearing && run && !placing) && !jump && $past(record_epoch) == epoch |->
      !time_at_or_after(now, $past(next_change)))
  else $error("gate list fell behind the time: now %0d.%09d, next change %0d.%09d", now.sec, now.ns,
              $past(next_change.sec), $past(next_change.ns));

  swap_ahead_of_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(write && !clearing && pend && !restart && swap_known) && !jump &&
      $past(record_epoch) == epoch |->
      !time_at_or_after(now, $past(swap_time)))
  else $error("gate swap time passed before the swap");

  // a list placed again after a time change walks to its placement time before it comes
  placement_ahead_of_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(write && !clearing && ((pend && restart && swap_known) || (run && placing))) &&
      !jump && $past(record_epoch) == epoch |->
      !time_at_or_after(place_limit, $past(place_time)))
  else $error("gate placement time %0d.%09d reached before the list was placed",
              $past(place_time.sec), $past(place_time.ns));

  mail_taken_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) mail_taken |-> mail_valid)
  else $error("gate request taken without one offered");

  mail_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      mail_valid && mail.gate[GATE_BANK_W-1:0] == GATE_BANK_W'(BANK) && !mail_taken |=>
      mail_valid && $stable(mail))
  else $error("gate request dropped or changed before it was taken");

endmodule
