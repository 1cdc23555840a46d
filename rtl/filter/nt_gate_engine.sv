module nt_gate_engine
  import nt_pkg::*;
  import nt_filter_gate_pkg::*;
#(
    parameter int BANK = 0,
    parameter int GCL_DEPTH = 64,
    localparam int ENTRY_W = $clog2(GCL_DEPTH),
    localparam int LIST_ADDR_W = BANK_INDEX_W + 1 + ENTRY_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  ptp_time_t                           now,
    input  ptp_time_t                           now_ahead,
    input  logic                                jump,
    input  logic               [   EPOCH_W-1:0] epoch,
    // visit of gate visit_index * 8 + BANK
    input  logic                                visit_valid,
    input  logic               [BANK_INDEX_W-1:0] visit_index,
    input  logic                                mail_valid,
    input  gate_mail_t                          mail,
    output logic                                mail_taken,
    // operational lists, written by the command side
    input  logic                                list_write,
    input  logic               [LIST_ADDR_W-1:0] list_write_addr,
    input  gate_entry_t                         list_write_data,
    // frame lookups
    input  logic                                record_read,
    input  logic               [BANK_INDEX_W-1:0] record_index,
    output gate_record_t                        record_data,
    // command reads
    input  logic               [BANK_INDEX_W-1:0] swap_index,
    output ptp_time_t                           swap_data,
    output logic               [BANK_GATES-1:0] status_run,
    output logic               [BANK_GATES-1:0] status_pending,
    output logic               [BANK_GATES-1:0] status_resync,
    output logic               [BANK_GATES-1:0] sel,
    output logic                                irq_swap,
    output logic                                clear_done
);

  typedef struct packed {
    logic                     run;
    logic                     sel;
    logic [LIST_INDEX_W-1:0]  index;
    logic [LIST_LENGTH_W-1:0] length;
    logic [CYCLE_TIME_W-1:0]  cycle_time;
    ptp_time_t                cycle_start;
    ptp_time_t                next_change;
    ptp_time_t                base;
    logic                     pend;
    logic                     pend_sel;
    logic                     swap_known;
    logic                     searching;
    logic                     resync;
    ptp_time_t                swap_time;
    logic                     placing;
    ptp_time_t                place_time;
    gate_state_t              place_state;
    logic [LIST_LENGTH_W-1:0] pend_length;
    logic [CYCLE_TIME_W-1:0]  pend_cycle_time;
    ptp_time_t                pend_base;
    gate_entry_t              pend_first;
    gate_record_t             record;
  } engine_state_t;

  localparam int STATE_W = $bits(engine_state_t);
  localparam int RECORD_W = $bits(gate_record_t);
  localparam int TIME_W = $bits(ptp_time_t);
  localparam int LIST_DEPTH = BANK_GATES * 2 * GCL_DEPTH;

  // clear after reset
  logic                     clearing;
  logic [BANK_INDEX_W-1:0]  clear_index;

  // visit pipeline
  logic                     e1_valid;
  logic [BANK_INDEX_W-1:0]  e1_index;
  engine_state_t            e1_state;
  logic                     e2_valid;
  logic [BANK_INDEX_W-1:0]  e2_index;
  engine_state_t            e2_state;
  logic                     e2_stale;
  time_order_t              e2_change_now;
  time_order_t              e2_change_place;
  time_order_t              e2_swap_now;
  time_order_t              e2_swap_change;
  logic                     e2_run;
  logic                     e2_placing;
  logic                     e2_swap_ready;
  logic                     e2_restart;
  logic                     e2_due;
  logic                     e2_swap_due;
  logic                     e2_swap_first;
  logic                     e2_mail;
  gate_entry_t              e2_entry;
  engine_state_t            next_state;
  logic                     append_entry;
  logic                     append_swap;
  logic                     config_swap;
  logic                     e3_write;
  logic [BANK_INDEX_W-1:0]  e3_index;
  engine_state_t            e3_state;
  logic                     e3_swap_write;

  logic [ENTRY_W-1:0]       read_entry;
  logic [LIST_ADDR_W-1:0]   list_read_addr;

  // search unit of the bank
  logic                     search_start;
  logic                     search_ack;
  logic                     search_abort;
  logic                     search_busy;
  logic                     search_done;
  ptp_time_t                search_result;
  ptp_time_t                search_place_time;
  logic [BANK_INDEX_W-1:0]  search_owner;

  logic                     state_write;
  logic [BANK_INDEX_W-1:0]  state_write_index;
  engine_state_t            state_write_data;
  gate_record_t             record_write_data;
  ptp_time_t                swap_write_data;

  function automatic gate_record_t idle_record(input gate_state_t admin,
                                               input logic [EPOCH_W-1:0] record_epoch);
    gate_record_t record;
    record.epoch = record_epoch;
    record.admin = admin;
    record.states = {GATE_STATES{admin}};
    record.changes = '0;
    return record;
  endfunction

  function automatic gate_record_t shift_in(input gate_record_t record, input gate_state_t state,
                                            input ptp_time_t change);
    gate_record_t shifted;
    shifted = record;
    for (int k = 0; k < GATE_STATES - 1; k++) begin
      shifted.states[k] = record.states[k+1];
    end
    for (int k = 0; k < GATE_CHANGES - 1; k++) begin
      shifted.changes[k] = record.changes[k+1];
    end
    shifted.states[GATE_STATES-1] = state;
    shifted.changes[GATE_CHANGES-1] = change;
    return shifted;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == BANK_INDEX_W'(BANK_GATES - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign clear_done = !clearing;

  // E0: gate state read
  nt_ram_1r1w #(
      .DEPTH(BANK_GATES),
      .WIDTH(STATE_W)
  ) u_state (
      .clk            (clk),
      .write_enable   (state_write),
      .write_addr     (state_write_index),
      .write_data     (state_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (visit_valid && !clearing),
      .read_addr      (visit_index),
      .read_data      (e1_state)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
    end else begin
      e1_valid <= visit_valid && !clearing;
      e2_valid <= e1_valid;
    end
  end

  always_ff @(posedge clk) begin
    e1_index <= visit_index;
  end

  // E1: due changes and the list entry to append
  assign read_entry = (e1_state.record.epoch != epoch) ? '0 : e1_state.index[ENTRY_W-1:0];
  assign list_read_addr = {e1_index, e1_state.sel, read_entry};

  nt_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH($bits(gate_entry_t))
  ) u_list (
      .clk            (clk),
      .write_enable   (list_write),
      .write_addr     (list_write_addr),
      .write_data     (list_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (e1_valid),
      .read_addr      (list_read_addr),
      .read_data      (e2_entry)
  );

  always_ff @(posedge clk) begin
    e2_index <= e1_index;
    e2_state <= e1_state;
    e2_stale <= e1_state.record.epoch != epoch;
    // the time compares out of the state RAM are split into seconds and nanoseconds here and
    // joined in E2, to keep a whole 80-bit compare off the RAM's late read data
    e2_change_now <= time_order(now_ahead, e1_state.next_change);
    e2_change_place <= time_order(e1_state.place_time, e1_state.next_change);
    e2_swap_now <= time_order(now_ahead, e1_state.swap_time);
    e2_swap_change <= time_order(e1_state.next_change, e1_state.swap_time);
    e2_run <= e1_state.run;
    e2_placing <= e1_state.placing;
    e2_swap_ready <= e1_state.pend && e1_state.swap_known;
    e2_restart <= e1_state.pend_sel == e1_state.sel;
    e2_mail <= mail_valid && mail.gate == {e1_index, GATE_BANK_W'(BANK)};
  end

  // E2: appends, search, commands
  // a list being placed walks its entries up to the placement time, and a restart is installed as
  // soon as its cycle start is known
  assign e2_due = e2_run && (e2_placing ? ordered(e2_change_place) : ordered(e2_change_now));
  assign e2_swap_due = e2_swap_ready && (e2_restart || ordered(e2_swap_now));
  assign e2_swap_first = !e2_run || ordered(e2_swap_change);
  assign append_entry = !e2_stale && e2_due && !(e2_swap_due && e2_swap_first);
  assign append_swap = !e2_stale && e2_swap_due && (e2_swap_first || append_entry);
  assign config_swap = append_swap && e2_state.pend_sel != e2_state.sel;

  always_comb begin
    engine_state_t state;
    ptp_time_t     entry_end;
    ptp_time_t     cycle_end;
    ptp_time_t     first_end;
    ptp_time_t     swap_cycle_end;
    logic          drop_search;

    state = e2_state;
    entry_end = time_add(e2_state.next_change, e2_entry.interval);
    cycle_end = time_add(e2_state.cycle_start, 32'(e2_state.cycle_time));
    first_end = time_add(e2_state.swap_time, e2_state.pend_first.interval);
    swap_cycle_end = time_add(e2_state.swap_time, 32'(e2_state.pend_cycle_time));
    search_start = 1'b0;
    search_ack = 1'b0;
    drop_search = 1'b0;

    // a time set or adjustment places the list again from its base time
    if (e2_stale) begin
      state.placing = 1'b0;
      state.record = idle_record(e2_state.record.admin, epoch);
      if (e2_state.run && !e2_state.pend) begin
        state.pend = 1'b1;
        state.pend_sel = e2_state.sel;
        state.pend_length = e2_state.length;
        state.pend_cycle_time = e2_state.cycle_time;
        state.pend_base = e2_state.base;
        state.pend_first = e2_entry;
      end
      state.resync = e2_state.run || e2_state.pend;
      state.run = 1'b0;
      state.swap_known = 1'b0;
      drop_search = e2_state.searching;
      state.searching = 1'b0;
    end

    if (append_entry) begin
      if (e2_state.placing) begin
        state.place_state = e2_entry.state;
      end else begin
        state.record = shift_in(state.record, e2_entry.state, e2_state.next_change);
      end
      if (e2_state.index == LIST_INDEX_W'(e2_state.length - 1'b1)) begin
        state.index = '0;
        state.cycle_start = cycle_end;
        state.next_change = cycle_end;
      end else begin
        state.index = e2_state.index + 1'b1;
        state.next_change = entry_end;
      end
    end

    if (append_swap) begin
      // a restart runs from its last cycle start and shows nothing until its placement time
      state.placing = !config_swap;
      state.place_state = e2_state.pend_first.state;
      if (config_swap) begin
        state.record = shift_in(state.record, e2_state.pend_first.state, e2_state.swap_time);
      end
      state.run = 1'b1;
      state.sel = e2_state.pend_sel;
      state.length = e2_state.pend_length;
      state.cycle_time = e2_state.pend_cycle_time;
      state.base = e2_state.pend_base;
      state.pend = 1'b0;
      state.swap_known = 1'b0;
      state.resync = 1'b0;
      if (e2_state.pend_length == LIST_LENGTH_W'(1)) begin
        state.index = '0;
        state.cycle_start = swap_cycle_end;
        state.next_change = swap_cycle_end;
      end else begin
        state.index = LIST_INDEX_W'(1);
        state.cycle_start = e2_state.swap_time;
        state.next_change = first_end;
      end
    end

    // a placed list shows the entry in effect at its placement time from then on
    if (!e2_stale && e2_state.placing && !e2_due && !append_swap) begin
      state.placing = 1'b0;
      state.record = shift_in(state.record, e2_state.place_state, e2_state.place_time);
    end

    // the bank's search unit serves one gate at a time
    if (!e2_stale && e2_state.searching && search_done && search_owner == e2_index) begin
      state.swap_time = search_result;
      state.place_time = search_place_time;
      state.swap_known = 1'b1;
      state.searching = 1'b0;
      state.resync = 1'b0;
      search_ack = 1'b1;
    end else if (!e2_stale && state.pend && !state.swap_known && !state.searching &&
                 !search_busy) begin
      state.searching = 1'b1;
      search_start = 1'b1;
    end

    // commands, after the list has moved on
    if (e2_mail) begin
      case (mail.kind)
        MAIL_ADMIN: begin
          state.record.admin = mail.admin;
          if (!mail.enable) begin
            state.run = 1'b0;
            state.placing = 1'b0;
            state.pend = 1'b0;
            state.resync = 1'b0;
            drop_search = drop_search || state.searching;
            state.searching = 1'b0;
          end
          if (!state.run || state.placing) begin
            state.record = idle_record(mail.admin, state.record.epoch);
          end
        end
        MAIL_CANCEL: begin
          if (state.pend && state.pend_sel != state.sel) begin
            state.pend = 1'b0;
            state.swap_known = 1'b0;
            drop_search = drop_search || state.searching;
            state.searching = 1'b0;
          end
        end
        MAIL_CONFIG: begin
          drop_search = drop_search || state.searching;
          state.pend = 1'b1;
          state.pend_sel = !state.sel;
          state.pend_length = mail.length;
          state.pend_cycle_time = mail.cycle_time;
          state.pend_base = mail.base;
          state.pend_first = mail.first;
          state.swap_known = 1'b0;
          state.searching = 1'b0;
          state.resync = 1'b0;
        end
        default: ;
      endcase
      if (drop_search) begin
        search_start = 1'b0;
      end
    end

    search_abort = jump || (e2_valid && drop_search && search_owner == e2_index);
    next_state = state;
  end

  assign mail_taken = e2_valid && e2_mail;

  nt_gate_search #(
      .GCL_DEPTH(GCL_DEPTH)
  ) u_search (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .abort     (search_abort),
      .start     (e2_valid && search_start),
      .periodic  (next_state.pend_sel == next_state.sel),
      .base      (next_state.pend_base),
      .cycle_time(next_state.pend_cycle_time),
      .ack       (e2_valid && search_ack),
      .busy      (search_busy),
      .done      (search_done),
      .result    (search_result),
      .place_time(search_place_time)
  );

  always_ff @(posedge clk) begin
    if (e2_valid && search_start) begin
      search_owner <= e2_index;
    end
  end

  // E3: writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e3_write <= 1'b0;
      e3_swap_write <= 1'b0;
      irq_swap <= 1'b0;
      status_run <= '0;
      status_pending <= '0;
      status_resync <= '0;
      sel <= '0;
    end else begin
      e3_write <= e2_valid;
      e3_swap_write <= e2_valid && search_ack;
      irq_swap <= e2_valid && config_swap;
      // status changes with the RAM writes, so a command reads the two together
      if (e3_write) begin
        status_run[e3_index] <= e3_state.run;
        status_pending[e3_index] <= e3_state.pend && e3_state.pend_sel != e3_state.sel;
        status_resync[e3_index] <= e3_state.resync;
        sel[e3_index] <= e3_state.sel;
      end
    end
  end

  always_ff @(posedge clk) begin
    e3_index <= e2_index;
    e3_state <= next_state;
  end

  assign state_write = clearing || e3_write;
  assign state_write_index = clearing ? clear_index : e3_index;
  assign state_write_data = clearing ? '0 : e3_state;
  assign record_write_data = clearing ? '0 : e3_state.record;
  assign swap_write_data = clearing ? '0 : e3_state.swap_time;

  nt_ram_1r1w #(
      .DEPTH(BANK_GATES),
      .WIDTH(RECORD_W)
  ) u_record (
      .clk            (clk),
      .write_enable   (state_write),
      .write_addr     (state_write_index),
      .write_data     (record_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (record_read),
      .read_addr      (record_index),
      .read_data      (record_data)
  );

  nt_ram_1r1w #(
      .DEPTH(BANK_GATES),
      .WIDTH(TIME_W)
  ) u_swap_time (
      .clk            (clk),
      .write_enable   (clearing || e3_swap_write),
      .write_addr     (state_write_index),
      .write_data     (swap_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (1'b1),
      .read_addr      (swap_index),
      .read_data      (swap_data)
  );

endmodule
