module nt_time_base
  import nt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          nt_time_ctl_if.server ctl,
          nt_time_if.source     time_out
);

  localparam int SUM_W = 35;
  localparam logic signed [SUM_W-1:0] NS_PER_SEC = SUM_W'(1_000_000_000);
  localparam logic [7:0] RESET_INC_NS = 8'd2;
  localparam logic [31:0] RESET_INC_FRAC = 32'h8F5C_28F6;

  logic        [     47:0] seconds;
  logic        [     31:0] nanoseconds;
  logic        [      7:0] inc_ns;
  logic        [     31:0] frac_ahead;
  logic                    frac_carry;
  logic        [     32:0] frac_sum;

  logic signed [SUM_W-1:0] adjust_term;
  logic signed [SUM_W-1:0] ns_sum;
  logic signed [SUM_W-1:0] ns_minus_one;
  logic signed [SUM_W-1:0] ns_minus_two;
  logic        [     31:0] ns_plus_one;
  logic        [     47:0] next_seconds;
  logic        [     31:0] next_nanoseconds;

  // The fraction runs one step ahead, so the carry into the nanoseconds of the step from cycle c
  // to c + 1 is a register at the start of cycle c. The increment is registered for the same
  // reason and takes effect one cycle after ctl shows it.
  assign frac_sum = {1'b0, frac_ahead} + {1'b0, ctl.inc_frac};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_ns <= RESET_INC_NS;
      frac_ahead <= RESET_INC_FRAC;
      frac_carry <= 1'b0;
    end else begin
      inc_ns <= ctl.inc_ns;
      if (ctl.set) begin
        frac_ahead <= ctl.inc_frac;
        frac_carry <= 1'b0;
      end else begin
        frac_ahead <= frac_sum[31:0];
        frac_carry <= frac_sum[32];
      end
    end
  end

  // nanoseconds, all wrap candidates in parallel
  assign adjust_term = ctl.adjust ? SUM_W'(signed'(ctl.adjust_ns)) : '0;
  assign ns_sum = signed'(SUM_W'(nanoseconds)) + signed'(SUM_W'(inc_ns)) + adjust_term
      + signed'(SUM_W'(frac_carry));
  assign ns_minus_one = ns_sum - NS_PER_SEC;
  assign ns_minus_two = ns_sum - 2 * NS_PER_SEC;
  assign ns_plus_one = 32'(ns_sum + NS_PER_SEC);

  // seconds, carry select
  always_comb begin
    if (!ns_minus_two[SUM_W-1]) begin
      next_nanoseconds = ns_minus_two[31:0];
      next_seconds = seconds + 48'd2;
    end else if (!ns_minus_one[SUM_W-1]) begin
      next_nanoseconds = ns_minus_one[31:0];
      next_seconds = seconds + 48'd1;
    end else if (ns_sum[SUM_W-1]) begin
      next_nanoseconds = ns_plus_one;
      next_seconds = seconds - 48'd1;
    end else begin
      next_nanoseconds = ns_sum[31:0];
      next_seconds = seconds;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_out.jump <= 1'b0;
    end else begin
      time_out.jump <= ctl.set || ctl.adjust;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seconds <= '0;
      nanoseconds <= '0;
    end else if (ctl.set) begin
      seconds <= ctl.set_value.sec;
      nanoseconds <= ctl.set_value.ns;
    end else begin
      seconds <= next_seconds;
      nanoseconds <= next_nanoseconds;
    end
  end

  assign ctl.now.sec = seconds;
  assign ctl.now.ns = nanoseconds;
  assign time_out.now.sec = seconds;
  assign time_out.now.ns = nanoseconds;
  assign time_out.elapsed = '0;
  assign time_out.elapsed_ahead = '0;
  assign time_out.step_ns = {1'b0, inc_ns} + {8'd0, frac_carry};

endmodule
