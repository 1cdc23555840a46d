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
    input  logic                          window_load,
    input  logic        [    INDEX_W-1:0] window_index,
    output gate_entry_t                   admin_entry,
    output logic        [NUM_CLASSES-1:0] gate_open,
    output time_left_t  [NUM_CLASSES-1:0] close,
    output logic                          hold,
    output logic                          swap,
    output logic                          admin_pending,
    output logic                          running,
    output logic        [    INDEX_W-1:0] oper_index,
    output logic        [ INTERVAL_W-1:0] oper_cycle_time,
    output logic                          admin_clearing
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

  // pending swap
  pend_state_t                    pend_state;
  logic                           pend_bank;
  list_params_t                   pend;
  list_head_t                     pend_head;
  logic                           pass_done;
  logic                           swap_known;
  logic signed  [     TIME_W-1:0] swap_step;

  // pending replacement of the oper list by itself after a time change
  pend_state_t                    restart_state;
  logic                           restart_known;
  logic signed  [     TIME_W-1:0] restart_step;

  // install pass
  logic                           pass_active;
  logic                           pass_grant;
  logic         [    INDEX_W-1:0] pass_index;
  logic                           pass_data;
  logic         [    INDEX_W-1:0] pass_data_index;
  logic                           pass_first;
  logic                           pass_head;
  logic                           pass_write;
  logic         [    INDEX_W-1:0] pass_write_index;
  gate_entry_t                    pass_held_entry;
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
  gate_runs_t                     next_runs;
  logic                           fetch;
  logic                           fetch_data;
  logic                           fetch_late;
  logic         [    INDEX_W-1:0] fetch_index;
  logic                           hold_state;
  class_times_t                   run_close_step;
  class_times_t                   cycle_close_step;
  class_times_t                   swap_close_step;
  class_times_t                   swap_cycle_close_step;
  class_times_t                   restart_close_step;
  class_times_t                   restart_cycle_close_step;
  class_times_t                   cycle_next_close_step;
  class_times_t                   entry_close_step;

  // cycle start engines, one for the swap and one for the replacement
  logic                           engine_start;
  logic                           engine_busy;
  logic                           engine_done;
  logic signed  [     TIME_W-1:0] engine_left;
  logic                           restart_start;
  logic                           restart_busy;
  logic                           restart_done;
  logic signed  [     TIME_W-1:0] restart_left;

  // The admin list has a RAM of its own. The install pass copies it into the bank that is not
  // oper, with the runs derived for every entry, and the runner reads the oper bank.
  nt_gate_admin #(
      .GCL_DEPTH(GCL_DEPTH)
  ) u_admin (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (gcl_write),
      .write_index (gcl_index),
      .write_entry (gcl_entry),
      .window_load (window_load),
      .window_index(window_index),
      .window_entry(admin_entry),
      .pass_read   (pass_active),
      .pass_index  (pass_index),
      .pass_grant  (pass_grant),
      .pass_entry  (pass_entry),
      .clearing    (admin_clearing)
  );

  gate_entry_t entry_read[2];
  gate_runs_t  runs_read [2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic is_oper;

    assign is_oper = oper_bank == 1'(b);

    nt_ram_1r1w #(
        .DEPTH(GCL_DEPTH),
        .WIDTH(ENTRY_BITS)
    ) u_entry_ram (
        .clk            (clk),
        .write_enable   (pass_write && !is_oper),
        .write_addr     (pass_write_index),
        .write_data     (pass_held_entry),
        .write_all_tiles(1'b0),
        .read_enable    (is_oper && fetch),
        .read_addr      (fetch_index),
        .read_data      (entry_read[b])
    );

    nt_ram_1r1w #(
        .DEPTH(GCL_DEPTH),
        .WIDTH(RUNS_BITS)
    ) u_run_ram (
        .clk            (clk),
        .write_enable   (pass_write && !is_oper),
        .write_addr     (pass_write_index),
        .write_data     (pass_next_runs),
        .write_all_tiles(1'b0),
        .read_enable    (is_oper && fetch),
        .read_addr      (fetch_index),
        .read_data      (runs_read[b])
    );
  end

  // The run sum reads the admin RAM's output, so it is split in halves and the high half is
  // formed for both carries, which keeps one 16-bit carry chain behind the RAM.
  localparam int RUN_LOW_W = 16;
  localparam int RUN_HIGH_W = RUN_W - RUN_LOW_W;

  function automatic logic [RUN_W:0] run_sum(input logic [RUN_W-1:0] length,
                                             input logic [INTERVAL_W-1:0] interval);
    logic [     RUN_W-1:0] addend;
    logic [   RUN_LOW_W:0] low;
    logic [RUN_HIGH_W:0] high;
    logic [RUN_HIGH_W:0] high_carry;
    addend = RUN_W'(interval);
    low = {1'b0, length[RUN_LOW_W-1:0]} + {1'b0, addend[RUN_LOW_W-1:0]};
    high = {1'b0, length[RUN_W-1:RUN_LOW_W]} + {1'b0, addend[RUN_W-1:RUN_LOW_W]};
    high_carry = {1'b0, length[RUN_W-1:RUN_LOW_W]} + {1'b0, addend[RUN_W-1:RUN_LOW_W]} + 1'b1;
    return {low[RUN_LOW_W] ? high_carry : high, low[RUN_LOW_W-1:0]};
  endfunction

  // a time sum in halves, the upper half ready for both carries
  localparam int TIME_LOW_W = TIME_W / 2;
  localparam int TIME_HIGH_W = TIME_W - TIME_LOW_W;

  function automatic logic signed [TIME_W-1:0] split_sum(input logic signed [TIME_W-1:0] first,
                                                         input logic signed [TIME_W-1:0] second);
    logic [   TIME_LOW_W:0] low;
    logic [TIME_HIGH_W-1:0] high;
    logic [TIME_HIGH_W-1:0] high_carry;
    low = {1'b0, first[TIME_LOW_W-1:0]} + {1'b0, second[TIME_LOW_W-1:0]};
    high = first[TIME_W-1:TIME_LOW_W] + second[TIME_W-1:TIME_LOW_W];
    high_carry = first[TIME_W-1:TIME_LOW_W] + second[TIME_W-1:TIME_LOW_W] + 1'b1;
    return {low[TIME_LOW_W] ? high_carry : high, low[TIME_LOW_W-1:0]};
  endfunction

  // runs of an entry from the runs of the entry after it
  function automatic gate_run_t run_of(input logic open, input logic first, input logic next_open,
                                       input logic [INTERVAL_W-1:0] interval,
                                       input gate_run_t next_run);
    gate_run_t           result;
    logic      [RUN_W:0] sum;
    sum = run_sum(next_run.length, interval);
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
      head.cycle_run[c].left = split_sum(head.first_run[c].left, TIME_W'(cycle_time));
    end
    return head;
  endfunction

  // a close time plus an addend, less the next step; an infinite time's count is never read
  function automatic time_left_t step_sum(input time_left_t close_time,
                                          input logic signed [TIME_W-1:0] add,
                                          input logic [STEP_W-1:0] less);
    time_left_t result;
    result.infinite = close_time.infinite;
    result.left = sum_less_step(close_time.left, add, less);
    return result;
  endfunction

  // Install pass, last entry first. Each entry and its runs are registered before the bank write,
  // so the run sum never meets the RAM's input setup. The head of the list is formed, and entry 0
  // written, a cycle after entry 0 is read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_active <= 1'b0;
      pass_data   <= 1'b0;
      pass_write  <= 1'b0;
      pass_head   <= 1'b0;
      pass_done   <= 1'b0;
    end else begin
      pass_data  <= pass_grant;
      pass_write <= pass_data;
      pass_head  <= pass_data && pass_data_index == '0;
      if (config_change) begin
        pass_active <= 1'b1;
        pass_done   <= 1'b0;
      end else if (pass_grant && pass_index == '0) begin
        pass_active <= 1'b0;
      end
      if (pass_head) begin
        pass_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (config_change) begin
      pass_index <= INDEX_W'(admin.length - 1'b1);
      pass_first <= 1'b1;
    end else if (pass_grant) begin
      pass_index <= pass_index - 1'b1;
    end
    if (pass_grant) begin
      pass_data_index <= pass_index;
    end
    if (pass_data) begin
      pass_first <= 1'b0;
      pass_next_runs <= pass_runs;
      pass_next_open <= pass_entry.states;
      pass_held_entry <= pass_entry;
      pass_write_index <= pass_data_index;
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

  nt_gate_start u_restart (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (restart_start),
      .now       (now),
      .step      (step),
      .base_sec  (oper.base_sec),
      .base_ns   (oper.base_ns),
      .cycle_time(oper.cycle_time),
      .busy      (restart_busy),
      .done      (restart_done),
      .start_left(restart_left)
  );

  // Times left are kept less the step of their cycle, which is known a cycle ahead, so no
  // subtract of the step sits in front of the compares and the close times. Every close time that
  // a list start or an entry change can load is also kept ready in a register of its own, so no
  // add sits in front of the close compares either.
  logic fire;
  logic fire_restart;
  logic cycle_end;
  logic entry_end;
  logic extend;
  logic last_next;

  assign fire = pend_state == PEND_ARMED && swap_step <= 0;
  assign fire_restart = restart_state == PEND_ARMED && restart_step <= 0 && !fire;
  assign cycle_end = installed && !cycle_hold && cycle_step <= 0;
  assign entry_end = installed && !entry_hold && entry_step <= 0;
  assign extend = (pend_state == PEND_ARMED && swap_step <= signed'(TIME_W'(oper.cycle_ext)))
      || (restart_state == PEND_ARMED && restart_step <= signed'(TIME_W'(oper.cycle_ext)));
  assign last_next = LENGTH_W'(index) + LENGTH_W'(2) >= oper.length;

  // A set or adjustment of the time places a pending swap again and starts a replacement of the
  // running list, also of one that a swap starts in that cycle.
  assign engine_start = config_change || (jump && pend_state != PEND_NONE);
  assign restart_start = jump && (installed || fire);

  logic                                       installed_next;
  gate_entry_t                                current_next;
  logic                                       take_entry;
  logic                                       start_list;
  class_times_t                               run_close_next;
  class_times_t                               cycle_close_next;
  class_times_t                               swap_close_next;
  class_times_t                               swap_cycle_close_next;
  class_times_t                               restart_close_next;
  class_times_t                               restart_cycle_close_next;
  class_times_t                               cycle_next_close_next;
  class_times_t                               close_next;
  logic                                       running_next;
  gate_entry_t                                start_entry;
  logic signed  [     TIME_W-1:0]             start_offset;
  logic                                       hold_next;

  // Every close register takes one sum of a time and an addend, each selected from registers, so
  // no more than one carry chain follows the list's decisions. The late next step meets only the
  // low bits and the select of the high bits (sum_less_step).
  logic signed  [     TIME_W-1:0]             cycle_next_close_add;
  logic         [NUM_CLASSES-1:0][TIME_W-1:0] swap_close_add;
  logic         [NUM_CLASSES-1:0][TIME_W-1:0] swap_cycle_close_add;
  logic         [NUM_CLASSES-1:0][TIME_W-1:0] restart_close_add;
  logic         [NUM_CLASSES-1:0][TIME_W-1:0] restart_cycle_close_add;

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
    restart_close_next = restart_close_step;
    restart_cycle_close_next = restart_cycle_close_step;
    cycle_next_close_next = cycle_next_close_step;
    cycle_next_close_add = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      swap_close_add[c] = '0;
      swap_cycle_close_add[c] = '0;
      restart_close_add[c] = '0;
      restart_cycle_close_add[c] = '0;
    end

    if (fire) begin
      installed_next = 1'b1;
      start_list = 1'b1;
      start_entry = pend_head.entry;
      start_offset = swap_step;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        swap_close_next[c] = TIME_NEVER;
        swap_cycle_close_next[c] = TIME_NEVER;
      end
    end else if (fire_restart) begin
      start_list   = 1'b1;
      start_offset = restart_step;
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
    // down with its start time; the close a cycle later adds the cycle time
    if (start_list) begin
      current_next = start_entry;
      cycle_next_close_add = TIME_W'(fire ? pend.cycle_time : oper.cycle_time);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (fire) begin
          run_close_next[c] = swap_close_step[c];
          cycle_close_next[c] = swap_cycle_close_step[c];
          cycle_next_close_next[c] = swap_cycle_close_step[c];
        end else if (fire_restart) begin
          run_close_next[c] = restart_close_step[c];
          cycle_close_next[c] = restart_cycle_close_step[c];
          cycle_next_close_next[c] = restart_cycle_close_step[c];
        end else begin
          run_close_next[c] = cycle_close_step[c];
          cycle_close_next[c] = cycle_next_close_step[c];
          cycle_next_close_next[c] = cycle_next_close_step[c];
        end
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
        swap_close_next[c] = '{infinite : pend_head.first_run[c].infinite, left: swap_step};
        swap_cycle_close_next[c] = '{infinite : pend_head.cycle_run[c].infinite, left: swap_step};
        swap_close_add[c] = pend_head.first_run[c].left;
        swap_cycle_close_add[c] = pend_head.cycle_run[c].left;
      end
    end

    // so is the replacement's, and a swap or the replacement itself ends it
    if (jump || fire || fire_restart) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        restart_close_next[c] = TIME_NEVER;
        restart_cycle_close_next[c] = TIME_NEVER;
      end
    end else if (restart_state == PEND_WAIT && restart_known) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        restart_close_next[c] = '{infinite : oper_head.first_run[c].infinite, left: restart_step};
        restart_cycle_close_next[c] = '{
            infinite : oper_head.cycle_run[c].infinite,
            left: restart_step
        };
        restart_close_add[c] = oper_head.first_run[c].left;
        restart_cycle_close_add[c] = oper_head.cycle_run[c].left;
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

    // The swap and replacement closes are taken from their registers: a close just placed
    // counts a cycle later, which is safe as the start lies at least 2,048 ns ahead, and one
    // just ended counts a cycle longer, which only closes earlier.
    // Before the first swap no list runs and every gate is open, yet the swap close still
    // applies while the gates are enabled. Otherwise a frame picked in the last cycles before
    // the swap would run into a gate that the new list closes.
    running_next = installed_next && admin.enable;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      time_left_t list_close;
      time_left_t start_close;
      list_close = time_min(run_close_next[c], cycle_close_next[c]);
      start_close = time_min(swap_close_step[c], restart_close_step[c]);
      close_next[c] = time_min(list_close, start_close);
      if (!running_next) begin
        close_next[c] = admin.enable ? start_close : TIME_NEVER;
      end
    end
  end

  // close of every class that opens with the prefetched entry, ready for the entry change; the
  // runs are registered after the bank read
  class_times_t entry_close_step_next;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic signed [TIME_W-1:0] base;
      logic signed [TIME_W-1:0] run;
      base = fetch_late ? entry_step : entry_close_step[c].left;
      run = fetch_late ? TIME_W'(next_runs[c].length) : '0;
      entry_close_step_next[c].infinite = fetch_late ? next_runs[c].infinite
          : entry_close_step[c].infinite;
      entry_close_step_next[c].left = sum_less_step(base, run, step_next);
    end
  end

  // times left in the next cycle, each a selected count and addend less the next step
  logic signed [TIME_W-1:0] entry_base;
  logic signed [TIME_W-1:0] entry_add;
  logic signed [TIME_W-1:0] cycle_base;
  logic signed [TIME_W-1:0] cycle_add;
  logic signed [TIME_W-1:0] swap_base;
  logic        [STEP_W-1:0] swap_less;
  logic signed [TIME_W-1:0] restart_base;
  logic        [STEP_W-1:0] restart_less;

  always_comb begin
    entry_base = entry_step;
    entry_add  = '0;
    cycle_base = cycle_step;
    cycle_add  = '0;
    if (start_list) begin
      entry_base = start_offset;
      entry_add  = TIME_W'(start_entry.interval);
      cycle_base = start_offset;
      cycle_add  = TIME_W'(fire ? pend.cycle_time : oper.cycle_time);
    end else if (take_entry) begin
      entry_add = TIME_W'(next_entry.interval);
    end
    swap_base = swap_step;
    swap_less = '0;
    if (!fire && !engine_start && engine_done) begin
      swap_base = engine_left;
      swap_less = step;
    end
    restart_base = restart_step;
    restart_less = '0;
    if (!restart_start && restart_done) begin
      restart_base = restart_left;
      restart_less = step;
    end
  end

  // runner and outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      installed <= 1'b0;
      oper_bank <= 1'b0;
      pend_state <= PEND_NONE;
      swap_known <= 1'b0;
      restart_state <= PEND_NONE;
      restart_known <= 1'b0;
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
        restart_close_step[c] <= TIME_NEVER;
        restart_cycle_close_step[c] <= TIME_NEVER;
        cycle_next_close_step[c] <= TIME_NEVER;
        entry_close_step[c] <= TIME_NEVER;
        close[c] <= TIME_NEVER;
      end
    end else begin
      installed <= installed_next;
      current   <= current_next;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        run_close_step[c] <= time_step(run_close_next[c], step_next);
        cycle_close_step[c] <= time_step(cycle_close_next[c], step_next);
        swap_close_step[c] <= step_sum(swap_close_next[c], signed'(swap_close_add[c]), step_next);
        swap_cycle_close_step[c] <= step_sum(
            swap_cycle_close_next[c], signed'(swap_cycle_close_add[c]), step_next
        );
        restart_close_step[c] <= step_sum(
            restart_close_next[c], signed'(restart_close_add[c]), step_next
        );
        restart_cycle_close_step[c] <= step_sum(
            restart_cycle_close_next[c], signed'(restart_cycle_close_add[c]), step_next
        );
        cycle_next_close_step[c] <= step_sum(
            cycle_next_close_next[c], cycle_next_close_add, step_next
        );
      end
      entry_close_step <= entry_close_step_next;
      close <= close_next;
      running <= running_next;
      gate_open <= running_next ? current_next.states : '1;
      swap <= fire;
      fetch <= 1'b0;

      entry_step <= sum_less_step(entry_base, entry_add, step_next);
      cycle_step <= sum_less_step(cycle_base, cycle_add, step_next);
      swap_step <= sum_less_step(swap_base, -signed'(TIME_W'(swap_less)), step_next);
      restart_step <= sum_less_step(restart_base, -signed'(TIME_W'(restart_less)), step_next);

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
        pend_bank  <= !oper_bank;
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

      // replacement bookkeeping
      if (restart_start) begin
        restart_state <= PEND_WAIT;
        restart_known <= 1'b0;
      end else if (fire || fire_restart) begin
        restart_state <= PEND_NONE;
      end else begin
        if (restart_done) begin
          restart_known <= 1'b1;
        end
        if (restart_state == PEND_WAIT && restart_known) begin
          restart_state <= PEND_ARMED;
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
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      oper_head <= pend_head;
    end
    if (pass_head) begin
      pend_head <= head_of(pass_held_entry, pass_next_runs, pend.cycle_time);
    end
  end

  // prefetch of the entry after the current one, registered before its close is formed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_data <= 1'b0;
      fetch_late <= 1'b0;
    end else begin
      fetch_data <= fetch;
      fetch_late <= fetch_data;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_data) begin
      next_entry <= entry_read[oper_bank];
      next_runs  <= runs_read[oper_bank];
    end
  end

  assign admin_pending = pend_state != PEND_NONE;
  assign oper_index = index;
  assign oper_cycle_time = oper.cycle_time;

  // the engines' busy flags are seen by the bound checker only
  logic unused_check;

  assign unused_check = ^{engine_busy, restart_busy};

endmodule
