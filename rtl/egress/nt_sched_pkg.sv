package nt_sched_pkg;

  import nt_pkg::*;

  localparam int GATE_OPS_W = 2;
  localparam int INTERVAL_W = 30;
  localparam int RUN_W = 31;
  localparam int TIME_W = 34;
  localparam int DUR_W = 10;
  localparam int STEP_W = 9;
  localparam int CREDIT_FRAC = 16;
  localparam int CREDIT_LIMIT_W = 24;
  localparam int CREDIT_W = CREDIT_LIMIT_W + CREDIT_FRAC + 2;
  localparam int IDLE_SLOPE_W = 23;

  localparam logic [INTERVAL_W-1:0] MIN_INTERVAL = INTERVAL_W'(32);
  localparam logic [INTERVAL_W-1:0] MIN_CYCLE_TIME = INTERVAL_W'(1024);
  localparam logic [INTERVAL_W-1:0] MAX_CYCLE_TIME = INTERVAL_W'(1_000_000_000);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam int START_LEAD_NS = 2048;

  // guard band byte allowances: FCS, preamble and delimiter, and at selection a tag push and
  // an R-TAG still to come
  localparam logic [LEN_W-1:0] SELECT_EXTRA_BYTES = LEN_W'(22);
  localparam logic [LEN_W-1:0] START_EXTRA_BYTES = LEN_W'(12);

  // a pick reaches its MAC's start permit 7 cycles (17.92 ns) later at the earliest
  localparam int SELECT_LEAD_NS = 18;

  // Wait of an express frame from its offer to its start behind the preemptable MAC. A frame
  // that starts in the cycle before the offer is cut after its smallest fragment, or sent whole
  // when less than a last fragment (60 bytes) would follow, and the longest frame that is never
  // cut has a tag pushed and an R-TAG inserted. Its last slot is followed by up to 2 cycles of gap
  // and alignment and the start cycle, counted at the lead's 18/7 ns a cycle.
  localparam int SELECT_LEAD_CYCLES = 7;
  localparam int WAIT_TAIL_CYCLES = 2;
  localparam int FRAGMENT_UNIT_BYTES = 64;
  localparam int UNCUT_REST_BYTES = 59;
  localparam int WHOLE_FRAME_BYTES = MAX_FRAME_LIMIT - FCS_BYTES + int'(SELECT_EXTRA_BYTES)
      - int'(START_EXTRA_BYTES);

  function automatic int wait_ns(input int frame_bytes);
    int cycles;
    cycles = (frame_bytes + WORD_BYTES - 1) / WORD_BYTES + WAIT_TAIL_CYCLES;
    return (cycles * SELECT_LEAD_NS + SELECT_LEAD_CYCLES - 1) / SELECT_LEAD_CYCLES;
  endfunction

  localparam logic [DUR_W-1:0] WHOLE_WAIT_NS = DUR_W'(wait_ns(WHOLE_FRAME_BYTES));

  function automatic logic [DUR_W-1:0] cut_wait_ns(input logic [1:0] add_frag_size);
    logic [DUR_W-1:0] result;
    result = '0;
    for (int size = 0; size < 4; size++) begin
      if (add_frag_size == 2'(size)) begin
        result = DUR_W'(wait_ns(FRAGMENT_UNIT_BYTES * (1 + size) + UNCUT_REST_BYTES));
      end
    end
    return result;
  endfunction

  // credit charged at eop on top of the beats: FCS, preamble and the 12-byte gap
  localparam int EOP_CHARGE_BITS = 192;

  typedef logic signed [CREDIT_W-1:0] credit_t;

  typedef enum logic [GATE_OPS_W-1:0] {
    OP_SET_GATES = 2'd0,
    OP_SET_HOLD = 2'd1,
    OP_SET_RELEASE = 2'd2,
    OP_SET_OTHER = 2'd3
  } gate_op_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0] states;
    gate_op_t               op;
    logic [INTERVAL_W-1:0]  interval;
  } gate_entry_t;

  // run of open time from an entry's start, per class
  typedef struct packed {
    logic infinite;
    logic [RUN_W-1:0] length;
  } gate_run_t;

  typedef gate_run_t [NUM_CLASSES-1:0] gate_runs_t;

  // time left until an instant, counted in elapsed nanoseconds
  typedef struct packed {
    logic infinite;
    logic signed [TIME_W-1:0] left;
  } time_left_t;

  localparam time_left_t TIME_NEVER = '{infinite : 1'b1, left: '0};

  typedef struct packed {
    logic                  enable;
    logic [47:0]           base_sec;
    logic [29:0]           base_ns;
    logic [INTERVAL_W-1:0] cycle_time;
    logic [INTERVAL_W-1:0] cycle_ext;
    logic [8:0]            length;
  } gate_admin_t;

  typedef struct packed {
    logic                      enable;
    logic [IDLE_SLOPE_W-1:0]   idle_slope;
    logic [CREDIT_LIMIT_W-1:0] hi_credit;
    logic [CREDIT_LIMIT_W-1:0] lo_credit;
  } cbs_cfg_t;

  // ceil((length + extra) * 82 / 256) + lead_ns, the 25 Gb/s byte time rounded up, with the lead
  // folded into the rounding constant so that no second adder follows
  function automatic logic [DUR_W-1:0] wire_duration(input logic [LEN_W-1:0] length,
                                                     input logic [LEN_W-1:0] extra,
                                                     input int               lead_ns);
    logic [  LEN_W:0] bytes;
    logic [LEN_W+7:0] scaled;
    bytes = {1'b0, length} + {1'b0, extra};
    scaled = ({7'd0, bytes} << 6) + ({7'd0, bytes} << 4) + ({7'd0, bytes} << 1)
        + (LEN_W + 8)'(255 + 256 * lead_ns);
    return DUR_W'(scaled >> 8);
  endfunction

  function automatic time_left_t time_min(input time_left_t a, input time_left_t b);
    if (a.infinite) begin
      return b;
    end
    if (b.infinite) begin
      return a;
    end
    return (a.left < b.left) ? a : b;
  endfunction

  // a time left plus a run, saturating nothing: both fit TIME_W
  function automatic time_left_t time_plus_run(input logic signed [TIME_W-1:0] left,
                                               input gate_run_t run);
    time_left_t result;
    result.infinite = run.infinite;
    result.left = left + TIME_W'(run.length);
    return result;
  endfunction

  // A sum less the step of the next cycle, which comes late from the time base. The sum and the
  // sum less 2^STEP_W are formed without the step, and the borrow of the low bits selects.
  function automatic logic signed [TIME_W-1:0] sum_less_step(input logic signed [TIME_W-1:0] base,
                                                             input logic signed [TIME_W-1:0] add,
                                                             input logic [STEP_W-1:0] step);
    logic [       TIME_W-1:0] sum;
    logic [TIME_W-STEP_W-1:0] high_borrowed;
    logic [         STEP_W:0] low;
    sum = base + add;
    high_borrowed = (TIME_W - STEP_W)'((base + add - (TIME_W'(1) << STEP_W)) >> STEP_W);
    low = {1'b0, sum[STEP_W-1:0]} - {1'b0, step};
    return {low[STEP_W] ? high_borrowed : sum[TIME_W-1:STEP_W], low[STEP_W-1:0]};
  endfunction

  function automatic time_left_t time_step(input time_left_t value, input logic [STEP_W-1:0] step);
    time_left_t result;
    result.infinite = value.infinite;
    result.left = value.infinite ? value.left : sum_less_step(value.left, '0, step);
    return result;
  endfunction

  function automatic logic fits(input logic [DUR_W-1:0] duration, input time_left_t close);
    return close.infinite || (!close.left[TIME_W-1] && TIME_W'(duration) <= close.left);
  endfunction

endpackage
