module nt_gate_search
  import nt_pkg::*;
  import nt_filter_gate_pkg::*;
#(
    parameter int GCL_DEPTH = 64
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  ptp_time_t                    now,
    input  logic                         abort,
    input  logic                         start,
    // a restart after a time change places the list on the new time: it takes the cycles before
    // the base time too and gives the last cycle start at or before its placement time
    input  logic                         periodic,
    input  ptp_time_t                    base,
    input  logic      [CYCLE_TIME_W-1:0] cycle_time,
    input  logic                         ack,
    output logic                         busy,
    output logic                         done,
    output ptp_time_t                    result,
    output ptp_time_t                    place_time
);

  // The first base + n * cycle_time at or after now + LEAD_NS, or for a placement the last at or
  // before now + the placement lead, without a divide. The remainder of
  // the elapsed time is built one bit a cycle: first seconds mod cycle_time, then
  // (seconds * 10^9 + nanoseconds) mod cycle_time by Horner's rule over the bits of 10^9.
  localparam int SEC_W = 48;
  localparam int SEC_LOW_W = 24;
  localparam int SEC_HIGH_W = SEC_W - SEC_LOW_W;
  localparam int NS_BITS = 30;
  localparam int REM_W = CYCLE_TIME_W + 1;
  localparam logic [31:0] PLACE_NS = PLACE_LEAD_NS + PLACE_ENTRY_NS * GCL_DEPTH;

  typedef enum logic [3:0] {
    SEARCH_IDLE,
    SEARCH_PREPARE,
    SEARCH_DIFFERENCE,
    SEARCH_BORROW,
    SEARCH_SECONDS,
    SEARCH_MIX,
    SEARCH_GAP,
    SEARCH_SUM,
    SEARCH_RESULT,
    SEARCH_DONE
  } search_state_e;

  search_state_e                    state;
  search_state_e                    state_next;
  logic                             seconds_pass;
  ptp_time_t                        target;
  ptp_time_t                        place_target;
  ptp_time_t                        lead_target;
  ptp_time_t                        start_time;
  ptp_time_t                        later;
  ptp_time_t                        earlier;
  logic          [            32:0] near_ns;
  logic          [       SEC_W-1:0] seconds_up;
  logic          [       SEC_W-1:0] seconds_down;
  logic          [     SEC_LOW_W:0] seconds_up_low;
  logic          [     SEC_LOW_W:0] seconds_down_low;
  logic          [CYCLE_TIME_W-1:0] period;
  logic          [       SEC_W-1:0] seconds;
  logic          [     SEC_LOW_W:0] seconds_low;
  logic          [     SEC_LOW_W:0] seconds_less_low;
  logic          [  SEC_HIGH_W-1:0] seconds_high;
  logic          [  SEC_HIGH_W-1:0] seconds_less_high;
  logic          [            32:0] nanoseconds;
  logic          [CYCLE_TIME_W-1:0] remainder;
  logic          [CYCLE_TIME_W-1:0] seconds_rem;
  logic          [         REM_W:0] seconds_rem_less;
  logic          [             5:0] step;
  logic                             half;
  logic          [CYCLE_TIME_W-1:0] gap;
  logic                             ahead;
  logic                             extend;

  logic          [       REM_W-1:0] doubled;
  logic          [         REM_W:0] doubled_less;
  logic          [CYCLE_TIME_W-1:0] added;
  logic          [         REM_W:0] added_less;
  logic                             scale_bit;

  // One conditional subtraction a step, each on one adder. The bit shifted in is selected by a
  // register of its own, not by a decode of the state, because it starts the carry chain.
  assign doubled = {remainder, seconds_pass ? seconds[SEC_W-1] : nanoseconds[NS_BITS-1]};
  assign doubled_less = {1'b0, doubled} - {2'b0, period};
  // used only when below the cycle time, so its top bit is never needed
  assign added = remainder + seconds_rem;
  assign added_less = {1'b0, remainder} + seconds_rem_less;
  assign scale_bit = NS_PER_SEC[step[4:0]];

  always_comb begin
    state_next = state;
    if (abort) begin
      state_next = SEARCH_IDLE;
    end else begin
      case (state)
        SEARCH_IDLE: if (start) state_next = SEARCH_PREPARE;
        SEARCH_PREPARE: state_next = SEARCH_DIFFERENCE;
        SEARCH_DIFFERENCE: state_next = (ahead && !extend) ? SEARCH_DONE : SEARCH_BORROW;
        SEARCH_BORROW: state_next = SEARCH_SECONDS;
        SEARCH_SECONDS: if (step == 6'(SEC_W - 1)) state_next = SEARCH_MIX;
        SEARCH_MIX: if (step == 6'd0 && half) state_next = SEARCH_GAP;
        SEARCH_GAP: state_next = SEARCH_SUM;
        SEARCH_SUM: state_next = SEARCH_RESULT;
        SEARCH_RESULT: state_next = SEARCH_DONE;
        SEARCH_DONE: if (ack) state_next = SEARCH_IDLE;
        default: state_next = SEARCH_IDLE;
      endcase
    end
  end

  // the flags the engine and the remainder step read are registers, not decodes of the state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEARCH_IDLE;
      busy <= 1'b0;
      done <= 1'b0;
      seconds_pass <= 1'b0;
    end else begin
      state <= state_next;
      busy <= state_next != SEARCH_IDLE;
      done <= state_next == SEARCH_DONE;
      seconds_pass <= state_next == SEARCH_SECONDS;
    end
  end

  // Both targets are formed from the time, and the late periodic flag only selects. The engine
  // reads the target from a copy, which keeps its load off the search's own paths.
  assign place_target = time_add(now, PLACE_NS);
  assign lead_target  = time_add(now, LEAD_NS);

  always_ff @(posedge clk) begin
    case (state)
      SEARCH_IDLE: begin
        target <= periodic ? place_target : lead_target;
        place_time <= periodic ? place_target : lead_target;
        start_time <= base;
        period <= cycle_time;
        result <= base;
        extend <= periodic;
      end
      SEARCH_PREPARE: begin
        // a base ahead of the target counts back from the base instead; the two times are
        // ordered into registers a cycle ahead, so the subtractors see no compare or select
        ahead <= time_at_or_after(start_time, target);
        // the seconds on either side of the target, low halves here and high halves next
        seconds_up_low <= {1'b0, target.sec[SEC_LOW_W-1:0]} + 1'b1;
        seconds_down_low <= {1'b0, target.sec[SEC_LOW_W-1:0]} - 1'b1;
        if (time_at_or_after(start_time, target)) begin
          later   <= start_time;
          earlier <= target;
        end else begin
          later   <= target;
          earlier <= start_time;
        end
      end
      SEARCH_DIFFERENCE: begin
        // the low halves of the seconds differences here, the high halves with their carries in
        // the next cycle
        seconds_low <= {1'b0, later.sec[SEC_LOW_W-1:0]} - {1'b0, earlier.sec[SEC_LOW_W-1:0]};
        seconds_less_low <= {1'b0, later.sec[SEC_LOW_W-1:0]} + {1'b0, ~earlier.sec[SEC_LOW_W-1:0]};
        nanoseconds <= {1'b0, later.ns} - {1'b0, earlier.ns};
        remainder <= '0;
        step <= '0;
        seconds_up <= {
          target.sec[SEC_W-1:SEC_LOW_W] + SEC_HIGH_W'(seconds_up_low[SEC_LOW_W]),
          seconds_up_low[SEC_LOW_W-1:0]
        };
        seconds_down <= {
          target.sec[SEC_W-1:SEC_LOW_W] - SEC_HIGH_W'(seconds_down_low[SEC_LOW_W]),
          seconds_down_low[SEC_LOW_W-1:0]
        };
      end
      SEARCH_BORROW: begin
        // the difference less one is formed beside it, as a + ~b, to keep a borrow chain off
        // the seconds register
        if (nanoseconds[32]) begin
          seconds <= {seconds_less_high, seconds_less_low[SEC_LOW_W-1:0]};
          nanoseconds <= nanoseconds + {1'b0, NS_PER_SEC};
        end else begin
          seconds <= {seconds_high, seconds_low[SEC_LOW_W-1:0]};
        end
      end
      SEARCH_SECONDS: begin
        remainder <= doubled_less[REM_W] ? doubled[CYCLE_TIME_W-1:0] :
            doubled_less[CYCLE_TIME_W-1:0];
        seconds <= seconds << 1;
        step <= step + 1'b1;
        if (step == 6'(SEC_W - 1)) begin
          remainder <= '0;
          step <= 6'(NS_BITS - 1);
          half <= 1'b0;
        end
      end
      SEARCH_MIX: begin
        half <= !half;
        if (!half) begin
          remainder <= doubled_less[REM_W] ? doubled[CYCLE_TIME_W-1:0] :
              doubled_less[CYCLE_TIME_W-1:0];
          nanoseconds <= nanoseconds << 1;
        end else begin
          if (scale_bit) begin
            remainder <= added_less[REM_W] ? added : added_less[CYCLE_TIME_W-1:0];
          end
          step <= step - 1'b1;
        end
      end
      SEARCH_GAP: begin
        // forward to the next cycle start, or for a placement back to the last one
        gap <= (ahead != extend) ? remainder : period - remainder;
      end
      SEARCH_SUM: begin
        // the nanoseconds moved by the gap
        if (extend) begin
          near_ns <= {1'b0, target.ns} - {3'b0, gap};
        end else begin
          near_ns <= {1'b0, target.ns} + {3'b0, gap};
        end
      end
      SEARCH_RESULT: begin
        result <= target;
        if (remainder != '0 && extend) begin
          if (near_ns[32]) begin
            result.ns  <= near_ns[31:0] + NS_PER_SEC;
            result.sec <= seconds_down;
          end else begin
            result.ns <= near_ns[31:0];
          end
        end else if (remainder != '0) begin
          if (near_ns >= {1'b0, NS_PER_SEC}) begin
            result.ns  <= near_ns[31:0] - NS_PER_SEC;
            result.sec <= seconds_up;
          end else begin
            result.ns <= near_ns[31:0];
          end
        end
      end
      default: ;
    endcase
  end

  // a borrow out of the low half shows as its top bit, and a carry out of a + ~b likewise
  assign seconds_high = later.sec[SEC_W-1:SEC_LOW_W] - earlier.sec[SEC_W-1:SEC_LOW_W] -
      SEC_HIGH_W'(seconds_low[SEC_LOW_W]);
  assign seconds_less_high = later.sec[SEC_W-1:SEC_LOW_W] + ~earlier.sec[SEC_W-1:SEC_LOW_W] +
      SEC_HIGH_W'(seconds_less_low[SEC_LOW_W]);

  // The seconds remainder is kept for the second pass, and its complement is formed in the first
  // step of that pass, which does not add it yet, so that no cycle holds two subtractions in series.
  always_ff @(posedge clk) begin
    if (state == SEARCH_SECONDS && step == 6'(SEC_W - 1)) begin
      seconds_rem <= doubled_less[REM_W] ? doubled[CYCLE_TIME_W-1:0] :
          doubled_less[CYCLE_TIME_W-1:0];
    end
    if (state == SEARCH_MIX && !half) begin
      seconds_rem_less <= {2'b0, seconds_rem} - {2'b0, period};
    end
  end


endmodule
