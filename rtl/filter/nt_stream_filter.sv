module nt_stream_filter
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_filter_gate_pkg::*;
#(
    parameter int METER_COUNT = 1024
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [MAX_DEST-1:0] no_match_drop,
    // cycle 0 of a maintenance slot; the MAC table fields of the operation are not read
    input  logic                      cmd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_op_t                 cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      rsp_valid,
    output tbl_rsp_t                  rsp,
    // cycle 7
    input  logic                      in_valid,
    input  pipe_rec_t                 in_rec,
    // cycle 8
    output logic                      lookup_valid,
    output logic       [  GATE_W-1:0] lookup_gate,
    output logic                      meter_early_valid,
    output logic       [ METER_W-1:0] meter_early_index,
    // cycle 9
    output logic                      s9_valid,
    output pipe_rec_t                 s9_rec,
    output logic                      s9_check,
    output logic                      s9_sdu_fail,
    output logic                      s9_no_match,
    output logic                      s9_lookup,
    output logic                      s9_meter_enable,
    output logic       [ METER_W-1:0] s9_meter,
    output logic                      clear_done
);

  localparam int CMD_CYCLES = 8;
  localparam int ENTRY_W = $bits(filter_entry_t);

  // commands act in cycles 7 and 8 of their slot, where frames read and write the filter
  logic          [CMD_CYCLES-1:0] cmd_stage;
  tbl_op_e                        cmd_op;
  logic          [          15:0] cmd_index;
  logic          [           3:0][31:0] cmd_data;
  logic                           cmd_bad;
  logic                           cmd_write;
  logic                           cmd_read_cycle;
  logic                           cmd_answer_cycle;
  filter_entry_t                  cmd_entry;

  logic                           clearing;
  logic          [  FILTER_W-1:0] clear_index;

  logic                           ram_write;
  logic          [  FILTER_W-1:0] ram_write_addr;
  filter_entry_t                  ram_write_data;
  logic          [  FILTER_W-1:0] ram_read_addr;
  filter_entry_t                  s8_entry;

  logic          [FILTER_COUNT-1:0] blocked;

  logic                           s8_valid;
  pipe_rec_t                      s8_rec;
  logic                           s8_check;
  logic                           s8_blocked;
  logic                           s8_oversize;
  logic                           s8_sdu_fail;

  // command capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_stage <= '0;
    end else begin
      cmd_stage <= {cmd_stage[CMD_CYCLES-2:0], cmd_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      cmd_op <= cmd.op;
      cmd_index <= cmd.index;
      cmd_data <= cmd.data[3:0];
    end
  end

  // checked a cycle after capture, so the command inputs reach registers alone
  always_ff @(posedge clk) begin
    if (cmd_stage[0]) begin
      cmd_bad <= !(cmd_op inside {TBL_OP_READ, TBL_OP_WRITE}) ||
          cmd_index >= 16'(FILTER_COUNT) ||
          (cmd_op == TBL_OP_WRITE && {1'b0, cmd_data[2][METER_W-1:0]} >= (METER_W + 1)'(METER_COUNT));
    end
  end

  assign cmd_read_cycle = cmd_stage[CMD_CYCLES-2];
  assign cmd_answer_cycle = cmd_stage[CMD_CYCLES-1];
  assign cmd_write = !cmd_bad && cmd_op == TBL_OP_WRITE;
  assign cmd_entry = '{
          max_sdu: cmd_data[0][MAX_SDU_W-1:0],
          gate: cmd_data[1][GATE_W-1:0],
          meter_enable: cmd_data[2][16],
          meter: cmd_data[2][METER_W-1:0],
          block_oversize: cmd_data[3][0]
      };

  // clear after reset, one row of every tile a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == FILTER_W'(RAM_TILE_DEPTH - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign clear_done = !clearing;

  // cycle 7: filter read
  assign ram_write = clearing || (cmd_read_cycle && cmd_write);
  assign ram_write_addr = clearing ? clear_index : cmd_index[FILTER_W-1:0];
  assign ram_write_data = clearing ? '0 : cmd_entry;
  assign ram_read_addr = cmd_read_cycle ? cmd_index[FILTER_W-1:0] : in_rec.stream.filter;

  nt_ram_1r1w #(
      .DEPTH(FILTER_COUNT),
      .WIDTH(ENTRY_W)
  ) u_filter (
      .clk            (clk),
      .write_enable   (ram_write),
      .write_addr     (ram_write_addr),
      .write_data     (ram_write_data),
      .write_all_tiles(clearing),
      .read_enable    (in_valid || cmd_read_cycle),
      .read_addr      (ram_read_addr),
      .read_data      (s8_entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s8_valid <= 1'b0;
    end else begin
      s8_valid <= in_valid;
    end
  end

  // directed and trapped frames, and frames already dropped, pass untouched
  always_ff @(posedge clk) begin
    s8_rec <= in_rec;
    s8_check <= in_valid && !in_rec.stream_bypass && !in_rec.discard;
  end

  // cycle 8: SDU check and gate lookup
  assign s8_blocked = blocked[s8_rec.stream.filter];
  assign s8_oversize = s8_entry.max_sdu != '0 &&
      {4'b0, s8_rec.length} + 16'(FCS_BYTES) > s8_entry.max_sdu;
  assign s8_sdu_fail = s8_blocked || s8_oversize;

  assign lookup_valid = s8_valid && s8_check && s8_rec.stream_hit && !s8_sdu_fail;
  assign lookup_gate = s8_entry.gate;
  assign meter_early_valid = s8_valid && s8_check && s8_rec.stream_hit && s8_entry.meter_enable;
  assign meter_early_index = s8_entry.meter;

  // blocked-due-to-oversize state; a command wins over a frame of an earlier slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked <= '0;
    end else if (cmd_answer_cycle && cmd_write) begin
      blocked[cmd_index[FILTER_W-1:0]] <= cmd_data[3][1];
    end else if (s8_valid && s8_check && s8_rec.stream_hit && s8_oversize &&
                 s8_entry.block_oversize) begin
      blocked[s8_rec.stream.filter] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s9_valid <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      s9_valid <= s8_valid;
      rsp_valid <= cmd_answer_cycle;
    end
  end

  always_ff @(posedge clk) begin
    s9_rec <= s8_rec;
    s9_check <= s8_valid && s8_check && s8_rec.stream_hit;
    s9_sdu_fail <= s8_sdu_fail;
    s9_no_match <= s8_valid && s8_check && !s8_rec.stream_hit && no_match_drop[s8_rec.port];
    s9_lookup <= lookup_valid;
    s9_meter_enable <= s8_entry.meter_enable;
    s9_meter <= s8_entry.meter;
  end

  // cycle 8: the answer holds the entry as read in cycle 7
  always_ff @(posedge clk) begin
    if (cmd_answer_cycle) begin
      rsp <= '0;
      rsp.status <= cmd_bad ? TBL_BAD_ARG : TBL_OK;
      if (!cmd_bad) begin
        rsp.index <= cmd_index;
        if (cmd_op == TBL_OP_READ) begin
          rsp.data[0] <= 32'(s8_entry.max_sdu);
          rsp.data[1] <= 32'(s8_entry.gate);
          rsp.data[2] <= {15'b0, s8_entry.meter_enable, 4'b0, s8_entry.meter};
          rsp.data[3] <= {30'b0, blocked[cmd_index[FILTER_W-1:0]], s8_entry.block_oversize};
        end
      end
    end
  end

endmodule
