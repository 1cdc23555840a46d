module nt_elapsed_offset
  import nt_pkg::*;
(
    input  logic            clk,
    input  elapsed_t        elapsed,
    input  logic     [31:0] offset,
    output elapsed_t        stamp_elapsed
);

  elapsed_t sum;

  // same two cycles as the time stamp, so both belong to one start character
  always_ff @(posedge clk) begin
    sum.ns <= elapsed.ns + offset;
    sum.frac <= elapsed.frac;
    stamp_elapsed <= sum;
  end

endmodule
