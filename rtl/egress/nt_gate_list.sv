module nt_gate_list
  import nt_pkg::*;
  import nt_sched_pkg::*;
#(
    parameter  int GCL_DEPTH = 64,
    localparam int INDEX_W   = $clog2(GCL_DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  ptp_time_t                     now,
    input  logic        [     STEP_W-1:0] step,
    input  logic        [     STEP_W-1:0] step_next,
    input  logic                          jump,
    input  gate_admin_t                   admin,
    input  logic                          config_change,
    input  logic                          gcl_write,
    input  logic        [    INDEX_W-1:0] gcl_index,
    input  gate_entry_t                   gcl_entry,
    output logic        [NUM_CLASSES-1:0] gate_open,
    output time_left_t  [NUM_CLASSES-1:0] close,
    output logic                          hold,
    output logic                          swap,
    output logic                          admin_pending,
    output logic                          running,
    output logic        [    INDEX_W-1:0] oper_index,
    output logic        [ INTERVAL_W-1:0] oper_cycle_time
);

  localparam int ENTRY_BITS = $bits(gate_entry_t);
  localparam int RUNS_BITS = $bits(gate_runs_t);
  localparam int LENGTH_W = 9;

  typedef enum logic [1:0] {
    PEND_NONE,
    PEND_WAIT,
    PEND_ARMED
  } pend_state_t;

  typedef time_left_t [NUM_CLASSES-1:0] class_times_t;

  // list parameters
  typedef struct packed {
    logic [47:0]           base_sec;
    logic [29:0]           base_ns;
    logic [INTERVAL_W-1:0] cycle_time;
    logic [INTERVAL_W-1:0] cycle_ext;
    logic [LENGTH_W-1:0]   length;
  } list_params_t;

  // entry 0 of a list with what the runner needs at a cycle start
  typedef struct packed {
    gate_entry_t  entry;
    class_times_t first_run;
    class_times_t cycle_run;
  } list_head_t;

  // bank state
  logic                           installed;
  logic                           oper_bank;
  list_params_t                   oper;
  list_head_t                     oper_head;

  // pending swap or replacement
  pend_state_t                    pend_state;
  logic                           pend_self;
  logic                           pend_bank;
  list_params_t                   pend;
  list_head_t                     pend_head;
  logic                           pass_done;
  logic                           swap_known;
  logic signed  [     TIME_W-1:0] swap_step;

  // install pass
  logic                           pass_active;
  logic         [    INDEX_W-1:0] pass_index;
  logic                           pass_data;
  logic         [    INDEX_W-1:0] pass_data_index;
  logic                           pass_first;
  gate_runs_t                     pass_next_runs;
  logic         [NUM_CLASSES-1:0] pass_next_open;
  gate_runs_t                     pass_runs;
  gate_entry_t                    pass_entry;

  // runner
  logic         [    INDEX_W-1:0] index;
  gate_entry_t                    current;
  logic signed  [     TIME_W-1:0] entry_step;
  logic                           entry_hold;
  logic signed  [     TIME_W-1:0] cycle_step;
  logic                           cycle_hold;
  gate_entry_t                    next_entry;
  logic                           fetch;
  logic                           fetch_data;
  logic         [    INDEX_W-1:0] fetch_index;
  logic                           hold_state;
  class_times_t                   run_close_step;
  class_times_t                   cycle_close_step;
  class_times_t                   swap_close_step;
  class_times_t                   swap_cycle_close_step;
  class_times_t                   cycle_next_close_step;
  class_times_t                   entry_close_step;

  // cycle start engine
  logic                           engine_start;
  logic                           engine_busy;
  logic                           engine_done;
  logic signed  [     TIME_W-1:0] engine_left;

  // RAM ports
  gate_entry_t                    entry_read       [2];
  gate_runs_t                     runs_read        [2];
  gate_entry_t                    oper_entry_read;
  gate_runs_t                     oper_runs_read;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic is_oper;

    assign is_oper = oper_bank == 1'(b);

    nt_ram_1r1w #(
        .DEPTH(GCL_DEPTH),
        .WIDTH(ENTRY_BITS)
    ) u_entry_ram (
        .clk         (clk),
        .write_enable(gcl_write && !is_oper),
        .write_addr  (gcl_index),
        .write_data  (gcl_entry),
        .read_enable (is_oper ? fetch : pass_active),
        .read_addr   (is_oper ? fetch_index : pass_index),
        .read_data   (entry_read[b])
    );

    nt_ram_1r1w #(
        .DEPTH(GCL_DEPTH),
        .WIDTH(RUNS_BITS)
    ) u_run_ram (
        .clk         (clk),
        .write_enable(pass_data && !is_oper),
        .write_addr  (pass_data_index),
        .write_data  (pass_runs),
        .read_enable (is_oper && fetch),
        .read_addr   (fetch_index),
        .read_data   (runs_read[b])
    );
  end

  assign oper_entry_read = entry_read[oper_bank];
  assign oper_runs_read = runs_read[oper_bank];
  assign pass_entry = entry_read[!oper_bank];

  // runs of an entry from the runs of the entry after it
  function automatic gate_run_t run_of(input logic open, input logic first, input logic next_open,
                                       input logic [INTERVAL_W-1:0] interval,
                                       input gate_run_t next_run);
    gate_run_t           result;
    logic      [RUN_W:0] sum;
    sum = {1'b0, next_run.length} + (RUN_W + 1)'(interval);
    result = '0;
    if (open) begin
      if (first || (next_open && next_run.infinite)) begin
        result.infinite = 1'b1;
      end else if (next_open) begin
        result.length = sum[RUN_W] ? RUN_MAX : sum[RUN_W-1:0];
      end else begin
        result.length = RUN_W'(interval);
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pass_runs[c] = run_of(pass_entry.states[c], pass_first, pass_next_open[c],
                            pass_entry.interval, pass_next_runs[c]);
    end
  end

  // time from a cycle start to the first close of each class, and to the one after a cycle
  function automatic list_head_t head_of(input gate_entry_t entry, input gate_runs_t runs,
                                         input logic [INTERVAL_W-1:0] cycle_time);
    list_head_t head;
    head.entry = entry;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head.first_run[c].infinite = entry.states[c] && runs[c].infinite;
      head.first_run[c].left = entry.states[c] ? TIME_W'(runs[c].length) : '0;
      head.cycle_run[c].infinite = head.first_run[c].infinite;
      head.cycle_run[c].left = head.first_run[c].left + TIME_W'(cycle_time);
    end
    return head;
  endfunction

  function automatic time_left_t after(input logic signed [TIME_W-1:0] left, input time_left_t run);
    time_left_t result;
    result.infinite = run.infinite;
    result.left = left + run.left;
    return result;
  endfunction

  function automatic time_left_t plus_cycle(input time_left_t close_time,
                                            input logic [INTERVAL_W-1:0] cycle_time);
    time_left_t result;
    result.infinite = close_time.infinite;
    result.left = close_time.left + TIME_W'(cycle_time);
    return result;
  endfunction

  // install pass, last entry first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_active <= 1'b0;
      pass_data   <= 1'b0;
      pass_done   <= 1'b0;
    end else begin
      pass_data <= pass_active;
      if (config_change) begin
        pass_active <= 1'b1;
        pass_done   <= 1'b0;
      end else if (pass_active && pass_index == '0) begin
        pass_active <= 1'b0;
      end
      if (pass_data && pass_data_index == '0) begin
        pass_done <= 1'b1;
      end
      if (jump && pend_state == PEND_NONE && installed) begin
        pass_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (config_change) begin
      pass_index <= INDEX_W'(admin.length - 1'b1);
      pass_first <= 1'b1;
    end else if (pass_active) begin
      pass_index <= pass_index - 1'b1;
    end
    if (pass_active) begin
      pass_data_index <= pass_index;
    end
    if (pass_data) begin
      pass_first <= 1'b0;
      pass_next_runs <= pass_runs;
      pass_next_open <= pass_entry.states;
    end
  end

  nt_gate_start u_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (engine_start),
      .now       (now),
      .step      (step),
      .base_sec  (pend.base_sec),
      .base_ns   (pend.base_ns),
      .cycle_time(pend.cycle_time),
      .busy      (engine_busy),
      .done      (engine_done),
      .start_left(engine_left)
  );

  // a set or adjustment of the time places the pending swap again, or the running list
  assign engine_start = config_change || (jump && (pend_state != PEND_NONE || installed));

  // Times left are kept less the step of their cycle, which is known a cycle ahead, so no
  // subtract of the step sits in front of the compares and the close times. Every close time that
  // a list start or an entry change can load is also kept ready in a register of its own, so no
  // add sits in front of the close compares either.
  logic fire;
  logic cycle_end;
  logic entry_end;
  logic extend;
  logic last_next;

  assign fire = pend_state == PEND_ARMED && swap_step <= 0;
  assign cycle_end = installed && !cycle_hold && cycle_step <= 0;
  assign entry_end = installed && !entry_hold && entry_step <= 0;
  assign extend = pend_state == PEND_ARMED && swap_step <= signed'(TIME_W'(oper.cycle_ext));
  assign last_next = LENGTH_W'(index) + LENGTH_W'(2) >= oper.length;

  logic                      installed_next;
  gate_entry_t               current_next;
  logic                      take_entry;
  logic                      start_list;
  class_times_t              run_close_next;
  class_times_t              cycle_close_next;
  class_times_t              swap_close_next;
  class_times_t              swap_cycle_close_next;
  class_times_t              cycle_next_close_next;
  class_times_t              entry_close_next;
  class_times_t              close_next;
  logic                      running_next;
  gate_entry_t               start_entry;
  logic signed  [TIME_W-1:0] start_offset;
  logic                      hold_next;

  // both outcomes of a list start formed ahead of the start selection
  class_times_t swap_second_close;
  class_times_t cycle_second_close;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      swap_second_close[c]  = plus_cycle(swap_cycle_close_step[c], pend.cycle_time);
      cycle_second_close[c] = plus_cycle(cycle_next_close_step[c], oper.cycle_time);
    end
  end

  always_comb begin
    installed_next = installed;
    current_next = current;
    take_entry = 1'b0;
    start_list = 1'b0;
    start_entry = oper_head.entry;
    start_offset = cycle_step;
    run_close_next = run_close_step;
    cycle_close_next = cycle_close_step;
    swap_close_next = swap_close_step;
    swap_cycle_close_next = swap_cycle_close_step;
    cycle_next_close_next = cycle_next_close_step;
    entry_close_next = entry_close_step;

    if (fire) begin
      installed_next = 1'b1;
      start_list = 1'b1;
      start_entry = pend_head.entry;
      start_offset = swap_step;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        swap_close_next[c] = TIME_NEVER;
        swap_cycle_close_next[c] = TIME_NEVER;
      end
    end else if (cycle_end && extend) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cycle_close_next[c] = TIME_NEVER;
        cycle_next_close_next[c] = TIME_NEVER;
      end
    end else if (cycle_end) begin
      start_list = 1'b1;
    end else if (entry_end) begin
      take_entry   = 1'b1;
      current_next = next_entry;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (next_entry.states[c] && !current.states[c]) begin
          run_close_next[c] = entry_close_step[c];
        end
      end
    end

    // the first close of a list equals the close after a cycle kept for it, because both count
    // down with its start time
    if (start_list) begin
      current_next = start_entry;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        run_close_next[c] = fire ? swap_close_step[c] : cycle_close_step[c];
        cycle_close_next[c] = fire ? swap_cycle_close_step[c] : cycle_next_close_step[c];
        cycle_next_close_next[c] = fire ? swap_second_close[c] : cycle_second_close[c];
      end
    end

    // close of every class that opens with the prefetched entry, ready for the entry change; no
    // list start or entry change falls in the cycle of a prefetch, as entries span several cycles
    if (fetch_data) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        entry_close_next[c] = time_plus_run(entry_step, oper_runs_read[c]);
      end
    end

    // the swap time is unknown while it is placed, and no frame started then can reach it
    if (config_change || jump) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        swap_close_next[c] = TIME_NEVER;
        swap_cycle_close_next[c] = TIME_NEVER;
      end
    end else if (pend_state == PEND_WAIT && swap_known && pass_done) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        swap_close_next[c] = after(swap_step, pend_head.first_run[c]);
        swap_cycle_close_next[c] = after(swap_step, pend_head.cycle_run[c]);
      end
    end

    hold_next = hold_state;
    if (start_list || take_entry) begin
      if (current_next.op == OP_SET_HOLD) begin
        hold_next = 1'b1;
      end else if (current_next.op == OP_SET_RELEASE) begin
        hold_next = 1'b0;
      end
    end

    running_next = installed_next && admin.enable;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      close_next[c] =
          time_min(time_min(run_close_next[c], cycle_close_next[c]), swap_close_next[c]);
      if (!running_next) begin
        close_next[c] = TIME_NEVER;
      end
    end
  end

  // times left in the next cycle, before its step
  logic signed [TIME_W-1:0] entry_left_next;
  logic signed [TIME_W-1:0] cycle_left_next;
  logic signed [TIME_W-1:0] swap_left_next;

  always_comb begin
    entry_left_next = entry_step;
    cycle_left_next = cycle_step;
    if (start_list) begin
      entry_left_next = start_offset + TIME_W'(start_entry.interval);
      cycle_left_next = start_offset + TIME_W'(fire ? pend.cycle_time : oper.cycle_time);
    end else if (take_entry) begin
      entry_left_next = entry_step + TIME_W'(next_entry.interval);
    end
    swap_left_next = swap_step;
    if (!fire && !engine_start && engine_done) begin
      swap_left_next = engine_left - TIME_W'(step);
    end
  end

  // runner and outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      installed <= 1'b0;
      oper_bank <= 1'b0;
      pend_state <= PEND_NONE;
      pend_self <= 1'b0;
      swap_known <= 1'b0;
      entry_hold <= 1'b1;
      cycle_hold <= 1'b1;
      fetch <= 1'b0;
      hold_state <= 1'b0;
      gate_open <= '1;
      hold <= 1'b0;
      swap <= 1'b0;
      running <= 1'b0;
      index <= '0;
      current <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        run_close_step[c] <= TIME_NEVER;
        cycle_close_step[c] <= TIME_NEVER;
        swap_close_step[c] <= TIME_NEVER;
        swap_cycle_close_step[c] <= TIME_NEVER;
        cycle_next_close_step[c] <= TIME_NEVER;
        entry_close_step[c] <= TIME_NEVER;
        close[c] <= TIME_NEVER;
      end
    end else begin
      installed <= installed_next;
      current   <= current_next;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        run_close_step[c]   <= time_step(run_close_next[c], step_next);
        cycle_close_step[c] <= time_step(cycle_close_next[c], step_next);
        swap_close_step[c]  <= time_step(swap_close_next[c], step_next);
        swap_cycle_close_step[c] <= time_step(swap_cycle_close_next[c], step_next);
        cycle_next_close_step[c] <= time_step(cycle_next_close_next[c], step_next);
        entry_close_step[c] <= time_step(entry_close_next[c], step_next);
      end
      close <= close_next;
      running <= running_next;
      gate_open <= running_next ? current_next.states : '1;
      swap <= fire && !pend_self;
      fetch <= 1'b0;

      entry_step <= entry_left_next - TIME_W'(step_next);
      cycle_step <= cycle_left_next - TIME_W'(step_next);
      swap_step <= swap_left_next - TIME_W'(step_next);

      if (start_list) begin
        index <= '0;
        entry_hold <= (fire ? pend.length : oper.length) == LENGTH_W'(1);
        cycle_hold <= 1'b0;
        fetch <= (fire ? pend.length : oper.length) != LENGTH_W'(1);
        fetch_index <= INDEX_W'(1);
      end else if (cycle_end && extend) begin
        cycle_hold <= 1'b1;
        entry_hold <= 1'b1;
      end else if (take_entry) begin
        index <= index + 1'b1;
        entry_hold <= last_next;
        fetch <= !last_next;
        fetch_index <= index + INDEX_W'(2);
      end

      hold_state <= hold_next;
      hold <= running_next && hold_next;

      // swap bookkeeping
      if (fire) begin
        oper_bank  <= pend_bank;
        pend_state <= PEND_NONE;
        swap_known <= 1'b0;
      end else if (config_change) begin
        pend_state <= PEND_WAIT;
        pend_self  <= 1'b0;
        pend_bank  <= !oper_bank;
        swap_known <= 1'b0;
      end else if (jump && pend_state == PEND_NONE && installed) begin
        pend_state <= PEND_WAIT;
        pend_self  <= 1'b1;
        pend_bank  <= oper_bank;
        swap_known <= 1'b0;
      end else if (jump && pend_state != PEND_NONE) begin
        pend_state <= PEND_WAIT;
        swap_known <= 1'b0;
      end else begin
        if (engine_done) begin
          swap_known <= 1'b1;
        end
        if (pend_state == PEND_WAIT && swap_known && pass_done) begin
          pend_state <= PEND_ARMED;
        end
      end
    end
  end

  // list parameters and cached heads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oper <= '0;
      pend <= '0;
    end else begin
      if (fire) begin
        oper <= pend;
      end
      if (config_change) begin
        pend.base_sec <= admin.base_sec;
        pend.base_ns <= admin.base_ns;
        pend.cycle_time <= admin.cycle_time;
        pend.cycle_ext <= admin.cycle_ext;
        pend.length <= admin.length;
      end else if (jump && pend_state == PEND_NONE && installed) begin
        pend <= oper;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      oper_head <= pend_head;
    end
    if (pass_data && pass_data_index == '0) begin
      pend_head <= head_of(pass_entry, pass_runs, pend.cycle_time);
    end else if (jump && pend_state == PEND_NONE && installed) begin
      pend_head <= oper_head;
    end
  end

  // prefetch of the entry after the current one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_data <= 1'b0;
    end else begin
      fetch_data <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_data) begin
      next_entry <= oper_entry_read;
    end
  end

  assign admin_pending = pend_state != PEND_NONE && !pend_self;
  assign oper_index = index;
  assign oper_cycle_time = oper.cycle_time;

  // the engine's busy flag is seen by the bound checker only
  logic unused_busy;

  assign unused_busy = engine_busy;

endmodule
