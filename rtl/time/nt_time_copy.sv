module nt_time_copy
  import nt_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input time_view_t       time_next,
          nt_time_if.source time_out
);

  localparam logic [63:0] AHEAD_RESET_UNITS = 64'(TIME_INC_RESET_UNITS) * 64'(ELAPSED_LEAD);
  localparam time_view_t VIEW_RESET = '{
      now: '0,
      jump: 1'b0,
      step_ns: 9'(TIME_INC_RESET_UNITS >> 32),
      elapsed: '0,
      elapsed_ahead: AHEAD_RESET_UNITS[63:16]
  };

  // Every consumer has its own copy, so synthesis must not join the copies again.
  (* keep *) time_view_t view;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view <= VIEW_RESET;
    end else begin
      view <= time_next;
    end
  end

  assign time_out.now = view.now;
  assign time_out.jump = view.jump;
  assign time_out.step_ns = view.step_ns;
  assign time_out.step_ns_next = time_next.step_ns;
  assign time_out.elapsed = view.elapsed;
  assign time_out.elapsed_ahead = view.elapsed_ahead;

endmodule
