module nt_gate_cmd
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_filter_gate_pkg::*;
#(
    parameter int GCL_DEPTH = 64,
    localparam int ENTRY_W = $clog2(GCL_DEPTH),
    localparam int LIST_ADDR_W = BANK_INDEX_W + 1 + ENTRY_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // cycle 0 of a maintenance slot; the MAC table fields of the operation are not read
    input  logic                                cmd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_op_t                           cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                rsp_valid,
    output tbl_rsp_t                            rsp,
    output logic                                irq_error,
    // gate engine
    output logic                                mail_valid,
    output gate_mail_t                          mail,
    input  logic                                mail_taken,
    output logic                                list_write,
    output logic               [     GATE_BANK_W-1:0] list_write_bank,
    output logic               [LIST_ADDR_W-1:0] list_write_addr,
    output gate_entry_t                         list_write_data,
    output logic               [     GATE_W-1:0] swap_gate,
    input  ptp_time_t                           swap_time,
    input  gate_status_t       [ GATE_COUNT-1:0] status,
    input  logic               [ GATE_COUNT-1:0] sel,
    output logic                                invalid_write,
    output logic               [     GATE_W-1:0] invalid_gate,
    output logic                                invalid_enable,
    output logic                                invalid_state,
    input  logic               [ GATE_COUNT-1:0] close_on_invalid,
    input  logic               [ GATE_COUNT-1:0] closed_invalid,
    output logic                                clear_done
);

  localparam int ADMIN_DEPTH = BANK_GATES * GCL_DEPTH;
  localparam int ADMIN_ADDR_W = BANK_INDEX_W + ENTRY_W;
  localparam int PARAM_W = $bits(gate_param_t);
  // the admin lists are deeper than the parameter RAM in every build
  localparam int CLEAR_W = ADMIN_ADDR_W;

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_ANSWER,
    CMD_LIST_READ,
    CMD_GATE_READ,
    CMD_ADMIN_MAIL,
    CMD_WALK_CHECK,
    CMD_DECIDE,
    CMD_CANCEL_MAIL,
    CMD_SETTLE,
    CMD_WALK_COPY,
    CMD_CONFIG_MAIL,
    CMD_REFUSE
  } cmd_state_e;

  cmd_state_e                      state;
  tbl_op_e                         op;
  tbl_id_e                         table_id;
  logic        [             15:0] index;
  // words 2 and 4 to 7 are held in param
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [TBL_DATA_WORDS-1:0][31:0] data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       GATE_W-1:0] gate;
  logic        [     ENTRY_W-1:0]  entry;
  gate_param_t                     param;
  logic                            config_change;
  tbl_status_e                     answer_status;
  logic                            bad_arg;
  gate_status_t                    status_q;
  ptp_time_t                       swap_q;

  logic        [    CLEAR_W-1:0]  clear_index;
  logic                            clearing;

  logic        [ LIST_LENGTH_W-1:0] walk_issue;
  logic        [ LIST_LENGTH_W-1:0] walk_data_index;
  logic                            walk_data_valid;
  logic        [          SUM_W-1:0] walk_sum;
  logic                            walk_short;
  gate_entry_t                     walk_first;
  logic                            copy_sel;

  logic        [GATE_BANKS-1:0]    admin_write;
  logic        [ADMIN_ADDR_W-1:0]  admin_write_addr;
  gate_entry_t                     admin_write_data;
  logic        [ADMIN_ADDR_W-1:0]  admin_read_addr;
  logic                            admin_read;
  gate_entry_t [GATE_BANKS-1:0]    admin_read_data;
  gate_entry_t                     admin_entry;
  logic                            param_write;
  logic        [       GATE_W-1:0] param_write_addr;
  gate_param_t                     param_write_data;
  gate_param_t                     param_read_data;

  // words 6 and 7 carry read results only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gate_param_t param_of(input logic [TBL_DATA_WORDS-1:0][31:0] words);
    gate_param_t value;
    value.enable = words[0][0];
    value.admin = '{open: words[0][1], ipv_valid: words[0][5], ipv: words[0][4:2]};
    value.length = words[1][LIST_LENGTH_W-1:0];
    value.cycle_time = words[2][CYCLE_TIME_W-1:0];
    value.base = '{sec: {words[5][15:0], words[4]}, ns: {2'b0, words[3][29:0]}};
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign bad_arg = !(cmd.op inside {TBL_OP_READ, TBL_OP_WRITE}) ||
      (cmd.table_id == TBL_GATE && cmd.index >= 16'(GATE_COUNT)) ||
      (cmd.table_id == TBL_GATE_LIST && {1'b0, cmd.index[7:0]} >= 9'(GCL_DEPTH));

  // Parameters and admin lists are cleared to zero after reset, one row of every tile a cycle. Both
  // RAMs hold at least a tile's rows, so the clear reaches every entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == CLEAR_W'(RAM_TILE_DEPTH - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign clear_done = !clearing;

  // command sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CMD_IDLE;
      rsp_valid <= 1'b0;
      irq_error <= 1'b0;
      mail_valid <= 1'b0;
      walk_data_valid <= 1'b0;
    end else begin
      rsp_valid <= 1'b0;
      irq_error <= 1'b0;
      walk_data_valid <= 1'b0;
      case (state)
        CMD_IDLE: begin
          if (cmd_valid) begin
            if (bad_arg) begin
              state <= CMD_ANSWER;
            end else if (cmd.table_id == TBL_GATE_LIST) begin
              state <= (cmd.op == TBL_OP_READ) ? CMD_LIST_READ : CMD_ANSWER;
            end else if (cmd.op == TBL_OP_READ) begin
              state <= CMD_GATE_READ;
            end else begin
              state <= CMD_ADMIN_MAIL;
              mail_valid <= 1'b1;
            end
          end
        end
        CMD_ADMIN_MAIL: begin
          if (mail_taken) begin
            mail_valid <= 1'b0;
            if (!config_change || !param.enable) begin
              state <= CMD_ANSWER;
            end else if (param.length == '0 || param.length > LIST_LENGTH_W'(GCL_DEPTH) ||
                         param.cycle_time < CYCLE_TIME_W'(MIN_INTERVAL_NS) ||
                         param.cycle_time > MAX_CYCLE_TIME_NS ||
                         data[3][29:0] >= NS_PER_SEC[29:0]) begin
              state <= CMD_REFUSE;
            end else begin
              state <= CMD_WALK_CHECK;
            end
          end
        end
        CMD_WALK_CHECK: begin
          walk_data_valid <= walk_issue < param.length;
          if (walk_data_valid && walk_data_index == param.length - 1'b1) begin
            state <= CMD_DECIDE;
          end
        end
        CMD_DECIDE: begin
          if (walk_short || walk_sum > SUM_W'(param.cycle_time)) begin
            state <= CMD_REFUSE;
          end else begin
            state <= CMD_CANCEL_MAIL;
            mail_valid <= 1'b1;
          end
        end
        CMD_CANCEL_MAIL: begin
          if (mail_taken) begin
            mail_valid <= 1'b0;
            state <= CMD_SETTLE;
          end
        end
        // the engine's copy select is written the cycle after the cancel is taken
        CMD_SETTLE: begin
          state <= CMD_WALK_COPY;
        end
        CMD_WALK_COPY: begin
          walk_data_valid <= walk_issue < param.length;
          if (walk_data_valid && walk_data_index == param.length - 1'b1) begin
            state <= CMD_CONFIG_MAIL;
            mail_valid <= 1'b1;
          end
        end
        CMD_CONFIG_MAIL: begin
          if (mail_taken) begin
            mail_valid <= 1'b0;
            state <= CMD_ANSWER;
          end
        end
        CMD_REFUSE: begin
          irq_error <= 1'b1;
          state <= CMD_ANSWER;
        end
        CMD_LIST_READ, CMD_GATE_READ: begin
          state <= CMD_ANSWER;
        end
        CMD_ANSWER: begin
          rsp_valid <= 1'b1;
          state <= CMD_IDLE;
        end
        default: state <= CMD_IDLE;
      endcase
    end
  end

  // command fields and the answer
  always_ff @(posedge clk) begin
    if (state == CMD_IDLE && cmd_valid) begin
      op <= cmd.op;
      table_id <= cmd.table_id;
      index <= cmd.index;
      data <= cmd.data;
      gate <= (cmd.table_id == TBL_GATE) ? cmd.index[GATE_W-1:0] : cmd.index[15:8];
      entry <= cmd.index[ENTRY_W-1:0];
      param <= param_of(cmd.data);
      config_change <= cmd.data[0][16];
      answer_status <= bad_arg ? TBL_BAD_ARG : TBL_OK;
      walk_issue <= '0;
      walk_sum <= '0;
      walk_short <= 1'b0;
    end

    case (state)
      CMD_ADMIN_MAIL: begin
        walk_issue <= '0;
      end
      CMD_WALK_CHECK, CMD_WALK_COPY: begin
        if (state == CMD_WALK_COPY && walk_issue == '0) begin
          copy_sel <= !sel[gate];
        end
        if (walk_issue < param.length) begin
          walk_issue <= walk_issue + 1'b1;
        end
        walk_data_index <= walk_issue;
        if (state == CMD_WALK_CHECK && walk_data_valid) begin
          walk_sum <= walk_sum + SUM_W'(admin_entry.interval);
          if (admin_entry.interval < MIN_INTERVAL_NS) begin
            walk_short <= 1'b1;
          end
          if (walk_data_index == '0) begin
            walk_first <= admin_entry;
          end
        end
      end
      CMD_DECIDE, CMD_CANCEL_MAIL, CMD_SETTLE: begin
        walk_issue <= '0;
      end
      CMD_REFUSE: begin
        answer_status <= TBL_BAD_ARG;
      end
      // the status and the swap time RAM are read in the same cycle
      CMD_GATE_READ: begin
        status_q <= status[gate];
      end
      CMD_ANSWER: begin
        swap_q <= swap_time;
      end
      default: ;
    endcase
  end

  // error flag of each gate
  logic [GATE_COUNT-1:0] error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= '0;
    end else if (state == CMD_REFUSE) begin
      error[gate] <= 1'b1;
    end else if (state == CMD_CONFIG_MAIL && mail_taken) begin
      error[gate] <= 1'b0;
    end
  end

  always_comb begin
    rsp = '0;
    rsp.status = answer_status;
    if (answer_status == TBL_OK) begin
      rsp.index = index;
      if (op == TBL_OP_READ && table_id == TBL_GATE_LIST) begin
        rsp.data[0] = {27'b0, admin_entry.state.ipv_valid, admin_entry.state.ipv,
                       admin_entry.state.open};
        rsp.data[1] = admin_entry.interval;
      end else if (op == TBL_OP_READ) begin
        rsp.data[0] = {22'b0, closed_invalid[gate], close_on_invalid[gate], 2'b0,
                       param_read_data.admin.ipv_valid, param_read_data.admin.ipv,
                       param_read_data.admin.open, param_read_data.enable};
        rsp.data[1] = {12'b0, error[gate], status_q.resync, status_q.config_pending, status_q.run,
                       7'b0, param_read_data.length};
        rsp.data[2] = {2'b0, param_read_data.cycle_time};
        rsp.data[3] = param_read_data.base.ns;
        rsp.data[4] = param_read_data.base.sec[31:0];
        rsp.data[5] = {swap_q.sec[47:32], param_read_data.base.sec[47:32]};
        rsp.data[6] = swap_q.ns;
        rsp.data[7] = swap_q.sec[31:0];
      end
    end
  end

  // engine requests
  always_comb begin
    mail = '0;
    mail.gate = gate;
    mail.enable = param.enable;
    mail.admin = param.admin;
    mail.length = param.length;
    mail.cycle_time = param.cycle_time;
    mail.base = param.base;
    mail.first = walk_first;
    case (state)
      CMD_CANCEL_MAIL: mail.kind = MAIL_CANCEL;
      CMD_CONFIG_MAIL: mail.kind = MAIL_CONFIG;
      default: mail.kind = MAIL_ADMIN;
    endcase
  end

  assign swap_gate = gate;

  // sticky state and its enable, written with the admin parameters
  assign invalid_write = state == CMD_ADMIN_MAIL && mail_taken;
  assign invalid_gate = gate;
  assign invalid_enable = data[0][8];
  assign invalid_state = data[0][9];

  // admin lists in eight banks, so that a clear takes 32 * GCL_DEPTH cycles
  assign admin_read = state == CMD_WALK_CHECK || state == CMD_WALK_COPY ||
      (state == CMD_IDLE && cmd_valid);
  assign admin_read_addr = (state == CMD_IDLE) ?
      {cmd.index[15:8+GATE_BANK_W], cmd.index[ENTRY_W-1:0]} :
      {gate[GATE_W-1:GATE_BANK_W], walk_issue[ENTRY_W-1:0]};

  always_comb begin
    admin_write = '0;
    admin_write_addr = {gate[GATE_W-1:GATE_BANK_W], entry};
    admin_write_data = '{state: '{open: data[0][0], ipv_valid: data[0][4], ipv: data[0][3:1]},
                         interval: data[1]};
    if (clearing) begin
      admin_write = '1;
      admin_write_addr = clear_index;
      admin_write_data = '0;
    end else if (state == CMD_ANSWER && table_id == TBL_GATE_LIST && op == TBL_OP_WRITE &&
                 answer_status == TBL_OK) begin
      admin_write[gate[GATE_BANK_W-1:0]] = 1'b1;
    end
  end

  for (genvar bank = 0; bank < GATE_BANKS; bank++) begin : g_admin
    nt_ram_1r1w #(
        .DEPTH(ADMIN_DEPTH),
        .WIDTH($bits(gate_entry_t))
    ) u_admin_list (
        .clk            (clk),
        .write_enable   (admin_write[bank]),
        .write_addr     (admin_write_addr),
        .write_data     (admin_write_data),
        .write_all_tiles(clearing),
        .read_enable    (admin_read),
        .read_addr      (admin_read_addr),
        .read_data      (admin_read_data[bank])
    );
  end

  assign admin_entry = admin_read_data[gate[GATE_BANK_W-1:0]];

  // copy into the engine's free list copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_write <= 1'b0;
    end else begin
      list_write <= state == CMD_WALK_COPY && walk_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    list_write_bank <= gate[GATE_BANK_W-1:0];
    list_write_addr <= {gate[GATE_W-1:GATE_BANK_W], copy_sel, walk_data_index[ENTRY_W-1:0]};
    list_write_data <= admin_entry;
  end

  // parameters
  assign param_write = clearing || (state == CMD_ADMIN_MAIL && mail_taken);
  assign param_write_addr = clearing ? clear_index[GATE_W-1:0] : gate;
  assign param_write_data = clearing ? '0 : param;

  nt_ram_1r1w #(
      .DEPTH(GATE_COUNT),
      .WIDTH(PARAM_W)
  ) u_param (
      .clk            (clk),
      .write_enable   (param_write),
      .write_addr     (param_write_addr),
      .write_data     (param_write_data),
      .write_all_tiles(clearing),
      .read_enable    (state == CMD_IDLE && cmd_valid),
      .read_addr      (cmd.index[GATE_W-1:0]),
      .read_data      (param_read_data)
  );

endmodule
