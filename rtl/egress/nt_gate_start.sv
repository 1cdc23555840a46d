module nt_gate_start
  import nt_pkg::*;
  import nt_sched_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  ptp_time_t                    now,
    input  logic        [    STEP_W-1:0] step,
    input  logic        [          47:0] base_sec,
    input  logic        [          29:0] base_ns,
    input  logic        [INTERVAL_W-1:0] cycle_time,
    output logic                         busy,
    output logic                         done,
    output logic signed [    TIME_W-1:0] start_left
);

  localparam int SEC_W = 48;
  localparam int NS_W = 30;
  localparam int REM_W = INTERVAL_W + 2;
  localparam logic [NS_W-1:0] NS_PER_SEC = NS_W'(1_000_000_000);
  localparam logic signed [TIME_W-1:0] LEAD = TIME_W'(START_LEAD_NS);

  typedef enum logic [3:0] {
    IDLE,
    SNAP,
    DIFF,
    SEC_WEIGHT,
    SEC_BITS,
    NS_BITS,
    TOTAL,
    PHASE,
    FINISH
  } state_t;

  state_t                       state;
  logic        [     SEC_W-1:0] target_sec;
  logic        [       SEC_W:0] target_sec_up;
  logic        [      NS_W-1:0] target_ns;
  logic        [     SEC_W-1:0] diff_sec;
  logic        [      NS_W-1:0] diff_ns;
  logic        [           5:0] bit_index;
  logic        [     REM_W-1:0] weight;
  logic        [     REM_W-1:0] sec_rem;
  logic        [     REM_W-1:0] ns_rem;
  logic signed [    TIME_W-1:0] lead_left;
  logic signed [    TIME_W-1:0] ahead;
  logic        [     REM_W-1:0] total;
  logic        [     REM_W-1:0] phase;
  logic                         future;
  logic        [INTERVAL_W-1:0] period;

  // time plus the lead, normalized
  logic        [        NS_W:0] lead_ns;
  logic        [        NS_W:0] lead_ns_wrapped;
  logic                         lead_carry;

  assign lead_ns = {1'b0, now.ns[NS_W-1:0]} + (NS_W + 1)'(START_LEAD_NS);
  assign lead_ns_wrapped = lead_ns - {1'b0, NS_PER_SEC};
  assign lead_carry = !lead_ns_wrapped[NS_W];

  // target minus base, normalized
  logic signed [ SEC_W:0] sub_sec;
  logic signed [  NS_W:0] sub_ns;
  logic signed [ SEC_W:0] norm_sec;
  logic        [NS_W-1:0] norm_ns;

  assign sub_sec = signed'({1'b0, target_sec}) - signed'({1'b0, base_sec});
  assign sub_ns = signed'({1'b0, target_ns}) - signed'({1'b0, base_ns});
  assign norm_sec = sub_ns[NS_W] ? sub_sec - 1 : sub_sec;
  assign norm_ns = NS_W'(sub_ns[NS_W] ? unsigned'(sub_ns) + {1'b0, NS_PER_SEC} : unsigned'(sub_ns));

  // A base under two seconds ahead lies 1 s or 2 s less norm_ns away. The three sums that can
  // give are formed from registers side by side, and a difference of exactly one second is found
  // by equality compares of the seconds, not from their difference.
  logic                     sec_one_short;
  logic signed [TIME_W-1:0] ahead_zero;
  logic signed [TIME_W-1:0] ahead_one;
  logic signed [TIME_W-1:0] ahead_two;

  assign sec_one_short = sub_ns[NS_W] ? base_sec == target_sec : {1'b0, base_sec} == target_sec_up;
  assign ahead_zero = TIME_W'(base_ns) - TIME_W'(target_ns);
  assign ahead_one = TIME_W'(base_ns) - TIME_W'(target_ns) + TIME_W'(NS_PER_SEC);
  assign ahead_two = TIME_W'(base_ns) - TIME_W'(target_ns) + TIME_W'(2 * 1_000_000_000);

  // one remainder step: r = 2r + add, reduced below the period
  function automatic logic [REM_W-1:0] reduce_step(input logic [REM_W-1:0] remainder,
                                                   input logic [REM_W-1:0] add,
                                                   input logic [INTERVAL_W-1:0] modulus);
    logic [REM_W:0] sum;
    logic [REM_W:0] minus_one;
    logic [REM_W:0] minus_two;
    sum = {remainder, 1'b0} + {1'b0, add};
    minus_one = sum - (REM_W + 1)'(modulus);
    minus_two = sum - ((REM_W + 1)'(modulus) << 1);
    if (!minus_two[REM_W]) begin
      return REM_W'(minus_two);
    end else if (!minus_one[REM_W]) begin
      return REM_W'(minus_one);
    end
    return REM_W'(sum);
  endfunction

  // phase to the next cycle start, from the remainder of both passes; both of its reductions are
  // formed side by side
  logic             total_over;
  logic [REM_W-1:0] phase_next;

  assign total_over = total >= REM_W'(period);

  always_comb begin
    if (total == '0 || total == REM_W'(period)) begin
      phase_next = '0;
    end else if (total_over) begin
      phase_next = (REM_W'(period) << 1) - total;
    end else begin
      phase_next = REM_W'(period) - total;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        state <= SNAP;
      end else begin
        case (state)
          SNAP: state <= DIFF;
          DIFF: begin
            // more than two seconds ahead: look again later
            if (norm_sec < -2) begin
              state <= SNAP;
            end else if (norm_sec < 0) begin
              state <= FINISH;
            end else begin
              state <= SEC_WEIGHT;
            end
          end
          SEC_WEIGHT: if (bit_index == '0) state <= SEC_BITS;
          SEC_BITS: if (bit_index == '0) state <= NS_BITS;
          NS_BITS: if (bit_index == '0) state <= TOTAL;
          TOTAL: state <= PHASE;
          PHASE: state <= FINISH;
          FINISH: begin
            state <= IDLE;
            done  <= 1'b1;
          end
          default: state <= IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      SNAP: begin
        target_sec <= now.sec + SEC_W'(lead_carry);
        target_sec_up <= {1'b0, now.sec} + (lead_carry ? (SEC_W + 1)'(2) : (SEC_W + 1)'(1));
        target_ns <= lead_carry ? lead_ns_wrapped[NS_W-1:0] : lead_ns[NS_W-1:0];
        lead_left <= LEAD - TIME_W'(step);
        period <= cycle_time;
      end
      DIFF: begin
        lead_left <= lead_left - TIME_W'(step);
        diff_sec <= SEC_W'(norm_sec);
        diff_ns <= norm_ns;
        future <= norm_sec < 0;
        if (sec_one_short) begin
          ahead <= sub_ns[NS_W] ? ahead_zero : ahead_one;
        end else begin
          ahead <= sub_ns[NS_W] ? ahead_one : ahead_two;
        end
        bit_index <= 6'(NS_W - 1);
        weight <= '0;
        sec_rem <= '0;
        ns_rem <= '0;
      end
      SEC_WEIGHT: begin
        lead_left <= lead_left - TIME_W'(step);
        weight <= reduce_step(weight, REM_W'(NS_PER_SEC[bit_index[4:0]]), period);
        bit_index <= (bit_index == '0) ? 6'(SEC_W - 1) : bit_index - 1'b1;
      end
      SEC_BITS: begin
        lead_left <= lead_left - TIME_W'(step);
        sec_rem   <= reduce_step(sec_rem, diff_sec[bit_index] ? weight : '0, period);
        bit_index <= (bit_index == '0) ? 6'(NS_W - 1) : bit_index - 1'b1;
      end
      NS_BITS: begin
        lead_left <= lead_left - TIME_W'(step);
        ns_rem <= reduce_step(ns_rem, REM_W'(diff_ns[bit_index[4:0]]), period);
        bit_index <= bit_index - 1'b1;
      end
      TOTAL: begin
        lead_left <= lead_left - TIME_W'(step);
        total <= sec_rem + ns_rem;
      end
      PHASE: begin
        lead_left <= lead_left - TIME_W'(step);
        phase <= phase_next;
      end
      FINISH: begin
        // the lead is kept less the steps so far, and this cycle's step meets only the low bits
        start_left <= sum_less_step(future ? ahead : TIME_W'(phase), lead_left, step);
      end
      default: ;
    endcase
  end

  assign busy = state != IDLE;

endmodule
