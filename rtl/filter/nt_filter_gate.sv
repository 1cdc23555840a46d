module nt_filter_gate
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_filter_gate_pkg::*;
#(
    parameter int METER_COUNT = 1024,
    parameter int GCL_DEPTH = 64,
    localparam int ENTRY_W = $clog2(GCL_DEPTH),
    localparam int LIST_ADDR_W = BANK_INDEX_W + 1 + ENTRY_W
) (
    input  logic                clk,
    input  logic                rst_n,
           nt_reg_bus_if.device bus,
           nt_time_if.sink      time_in,
    // cycle 0: the slot's maintenance operation
    input  maint_op_t           op,
    input  logic                maint_slot,
    output logic                rsp_valid,
    output tbl_rsp_t            rsp,
    // cycle 7 in, cycle 10 out
    input  logic                in_valid,
    input  pipe_rec_t           in_rec,
    output logic                out_valid,
    output pipe_rec_t           out_rec,
    // cycle 8: the meter a frame will use, before its discard is known
    output logic                meter_early_valid,
    output logic [METER_W-1:0]  meter_early_index,
    // cycle 13: the meter's color of the same frames
    input  logic                late_valid,
    input  pipe_rec_t           late_rec,
    output family_ev_t          filter_ev,
    output logic                irq_swap,
    output logic                irq_error,
    output logic                clear_done
);

  localparam int COUNT_DELAY = 4;
  localparam int REG_PORT_W = 4;

  typedef struct packed {
    logic                matching;
    logic                passing;
    logic                not_passing;
    logic                not_passing_sdu;
    logic                passing_sdu;
    logic [FILTER_W-1:0] filter;
  } count_t;

  // registers
  logic [MAX_DEST-1:0] no_match_drop;
  logic                reg_mapped_write;
  logic                reg_mapped_read;

  // commands
  logic                filter_cmd;
  logic                gate_cmd;
  logic                filter_rsp_valid;
  tbl_rsp_t            filter_rsp;
  logic                gate_rsp_valid;
  tbl_rsp_t            gate_rsp;

  // frames
  logic                lookup_valid;
  logic [GATE_W-1:0]   lookup_gate;
  gate_state_t         gate_state;
  logic                s9_valid;
  pipe_rec_t           s9_rec;
  logic                s9_check;
  logic                s9_sdu_fail;
  logic                s9_no_match;
  logic                s9_lookup;
  logic                s9_meter_enable;
  logic [METER_W-1:0]  s9_meter;
  pipe_rec_t           c9_rec;
  count_t              c9_count;
  count_t [COUNT_DELAY-1:0] count_q;

  // gate engine and command side
  logic                mail_valid;
  gate_mail_t          mail;
  logic                mail_taken;
  logic                list_write;
  logic [GATE_BANK_W-1:0]   list_write_bank;
  logic [LIST_ADDR_W-1:0] list_write_addr;
  gate_entry_t         list_write_data;
  logic [GATE_W-1:0]   swap_gate;
  ptp_time_t           swap_time;
  gate_status_t [GATE_COUNT-1:0] gate_status;
  logic [GATE_COUNT-1:0] gate_sel;
  logic                invalid_write;
  logic [GATE_W-1:0]   invalid_gate;
  logic                invalid_enable;
  logic                invalid_state;
  logic [GATE_COUNT-1:0] close_on_invalid;
  logic [GATE_COUNT-1:0] closed_invalid;
  logic                filter_clear_done;
  logic                gate_clear_done;
  logic                cmd_clear_done;
  logic                unused_inputs;

  assign unused_inputs = ^{maint_slot, late_rec};

  // FILTER_PORT[p] at 4 * p
  assign reg_mapped_write = bus.wr_addr[11:6] == '0 && bus.wr_addr[5:2] <= REG_PORT_W'(HOST_PORT);
  assign reg_mapped_read = bus.rd_addr[11:6] == '0 && bus.rd_addr[5:2] <= REG_PORT_W'(HOST_PORT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      no_match_drop <= '0;
    end else if (bus.wr_valid && reg_mapped_write && bus.wr_strb[0]) begin
      no_match_drop[bus.wr_addr[5:2]] <= bus.wr_data[0];
    end
  end

  nt_reg_bus_ack u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .wr_mapped(reg_mapped_write),
      .wr_hold  (1'b0),
      .wr_done  (1'b0),
      .rd_mapped(reg_mapped_read),
      .rd_value ({31'b0, no_match_drop[bus.rd_addr[5:2]]})
  );

  // table commands
  assign filter_cmd = op.kind == MAINT_UNIT_CMD && op.table_id == TBL_FILTER;
  assign gate_cmd = op.kind == MAINT_UNIT_CMD && op.table_id inside {TBL_GATE, TBL_GATE_LIST};

  // table answers, registered at the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= filter_rsp_valid || gate_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp <= filter_rsp_valid ? filter_rsp : gate_rsp;
  end

  // cycles 7 and 8: filter
  nt_stream_filter #(
      .METER_COUNT(METER_COUNT)
  ) u_filter (
      .clk              (clk),
      .rst_n            (rst_n),
      .no_match_drop    (no_match_drop),
      .cmd_valid        (filter_cmd),
      .cmd              (op),
      .rsp_valid        (filter_rsp_valid),
      .rsp              (filter_rsp),
      .in_valid         (in_valid),
      .in_rec           (in_rec),
      .lookup_valid     (lookup_valid),
      .lookup_gate      (lookup_gate),
      .meter_early_valid(meter_early_valid),
      .meter_early_index(meter_early_index),
      .s9_valid         (s9_valid),
      .s9_rec           (s9_rec),
      .s9_check         (s9_check),
      .s9_sdu_fail      (s9_sdu_fail),
      .s9_no_match      (s9_no_match),
      .s9_lookup        (s9_lookup),
      .s9_meter_enable  (s9_meter_enable),
      .s9_meter         (s9_meter),
      .clear_done       (filter_clear_done)
  );

  // cycles 7 to 9: gate at the last-byte time
  nt_stream_gate #(
      .GCL_DEPTH(GCL_DEPTH)
  ) u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_in         (time_in),
      .time_valid      (in_valid),
      .time_arrival    (in_rec.arrival),
      .lookup_valid    (lookup_valid),
      .lookup_gate     (lookup_gate),
      .gate_state      (gate_state),
      .mail_valid      (mail_valid),
      .mail            (mail),
      .mail_taken      (mail_taken),
      .list_write      (list_write),
      .list_write_bank (list_write_bank),
      .list_write_addr (list_write_addr),
      .list_write_data (list_write_data),
      .swap_gate       (swap_gate),
      .swap_time       (swap_time),
      .status          (gate_status),
      .sel             (gate_sel),
      .invalid_write   (invalid_write),
      .invalid_gate    (invalid_gate),
      .invalid_enable  (invalid_enable),
      .invalid_state   (invalid_state),
      .close_on_invalid(close_on_invalid),
      .closed_invalid  (closed_invalid),
      .irq_swap        (irq_swap),
      .clear_done      (gate_clear_done)
  );

  nt_gate_cmd #(
      .GCL_DEPTH(GCL_DEPTH)
  ) u_gate_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_valid       (gate_cmd),
      .cmd             (op),
      .rsp_valid       (gate_rsp_valid),
      .rsp             (gate_rsp),
      .irq_error       (irq_error),
      .mail_valid      (mail_valid),
      .mail            (mail),
      .mail_taken      (mail_taken),
      .list_write      (list_write),
      .list_write_bank (list_write_bank),
      .list_write_addr (list_write_addr),
      .list_write_data (list_write_data),
      .swap_gate       (swap_gate),
      .swap_time       (swap_time),
      .status          (gate_status),
      .sel             (gate_sel),
      .invalid_write   (invalid_write),
      .invalid_gate    (invalid_gate),
      .invalid_enable  (invalid_enable),
      .invalid_state   (invalid_state),
      .close_on_invalid(close_on_invalid),
      .closed_invalid  (closed_invalid),
      .clear_done      (cmd_clear_done)
  );

  assign clear_done = filter_clear_done && gate_clear_done && cmd_clear_done;

  // cycle 9: verdict
  always_comb begin
    c9_rec = s9_rec;
    c9_count = '0;
    c9_count.filter = s9_rec.stream.filter;
    c9_count.matching = s9_check;
    c9_count.not_passing_sdu = s9_check && s9_sdu_fail;
    c9_count.passing_sdu = s9_check && !s9_sdu_fail;
    c9_count.passing = s9_lookup && gate_state.open;
    c9_count.not_passing = s9_lookup && !gate_state.open;
    if (s9_no_match || (s9_check && s9_sdu_fail)) begin
      c9_rec.discard = 1'b1;
      c9_rec.drop_reason = DROP_FILTER;
    end else if (s9_lookup && !gate_state.open) begin
      c9_rec.discard = 1'b1;
      c9_rec.drop_reason = DROP_GATE;
    end else if (s9_lookup) begin
      c9_rec.ipv_valid = gate_state.ipv_valid;
      c9_rec.ipv = gate_state.ipv;
      c9_rec.meter_valid = s9_meter_enable;
      c9_rec.meter = s9_meter;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s9_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_rec <= c9_rec;
  end

  // cycles 10 to 13: counters wait for the meter's color
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      filter_ev <= '0;
    end else begin
      count_q[0] <= s9_valid ? c9_count : '0;
      for (int stage = 1; stage < COUNT_DELAY; stage++) begin
        count_q[stage] <= count_q[stage-1];
      end
      filter_ev <= '0;
      filter_ev.valid <= count_q[COUNT_DELAY-1].matching;
      filter_ev.index <= FAMILY_INDEX_W'(count_q[COUNT_DELAY-1].filter);
      filter_ev.inc[FCNT_MATCHING] <= count_q[COUNT_DELAY-1].matching;
      filter_ev.inc[FCNT_PASSING] <= count_q[COUNT_DELAY-1].passing;
      filter_ev.inc[FCNT_NOT_PASSING] <= count_q[COUNT_DELAY-1].not_passing;
      filter_ev.inc[FCNT_NOT_PASSING_SDU] <= count_q[COUNT_DELAY-1].not_passing_sdu;
      filter_ev.inc[FCNT_PASSING_SDU] <= count_q[COUNT_DELAY-1].passing_sdu;
      filter_ev.inc[FCNT_RED] <= count_q[COUNT_DELAY-1].passing && late_valid &&
          late_rec.color == COLOR_RED;
    end
  end

endmodule
