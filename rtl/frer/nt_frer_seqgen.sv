module nt_frer_seqgen
  import nt_pkg::*;
  import nt_frer_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // cycle 7: the slot's operation
    input  frer_op_e                 early_op,
    input  logic     [   FRER_W-1:0] early_index,
    input  logic     [SEQ_NUM_W-1:0] early_value,
    // cycle 12: a frame that takes a number
    input  logic                     commit_enable,
    output logic     [SEQ_NUM_W-1:0] cur_number,
    output logic                     clear_done
);

  localparam int FORWARD_DEPTH = 4;

  // initialization
  logic              clearing;
  logic [FRER_W-1:0] clear_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
      clear_done <= 1'b0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == FRER_W'(FRER_COUNT - 1)) begin
        clearing   <= 1'b0;
        clear_done <= 1'b1;
      end
    end
  end

  // cycle 7: read
  logic     [SEQ_NUM_W-1:0]                read_data;
  logic                                    write;
  logic     [   FRER_W-1:0]                write_index;
  logic     [SEQ_NUM_W-1:0]                write_data;
  logic     [SEQ_NUM_W-1:0]                next_number;

  // cycles 8 to 12
  frer_op_e [         12:8]                s_op;
  logic     [         12:8][   FRER_W-1:0] s_index;
  logic     [         12:8][SEQ_NUM_W-1:0] s_value;
  logic     [SEQ_NUM_W-1:0]                s9_number;
  logic     [SEQ_NUM_W-1:0]                s10_number;
  logic     [SEQ_NUM_W-1:0]                s11_number;

  nt_ram_1r1w #(
      .DEPTH(FRER_COUNT),
      .WIDTH(SEQ_NUM_W)
  ) u_ram (
      .clk            (clk),
      .write_enable   (write),
      .write_addr     (write_index),
      .write_data     (write_data),
      .write_all_tiles(1'b0),
      .read_enable    (early_op != FRER_OP_NONE),
      .read_addr      (early_index),
      .read_data      (read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_op <= {5{FRER_OP_NONE}};
    end else begin
      s_op <= {s_op[11:8], early_op};
    end
  end

  always_ff @(posedge clk) begin
    s_index <= {s_index[11:8], early_index};
    s_value <= {s_value[11:8], early_value};
    s9_number <= read_data;
    s10_number <= s9_number;
    s11_number <= s10_number;
  end

  // the last four decisions, newest first
  logic [FORWARD_DEPTH-1:0]                recent_valid;
  logic [FORWARD_DEPTH-1:0][   FRER_W-1:0] recent_index;
  logic [FORWARD_DEPTH-1:0][SEQ_NUM_W-1:0] recent_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[FORWARD_DEPTH-2:0], s_op[12] != FRER_OP_NONE};
    end
  end

  always_ff @(posedge clk) begin
    recent_index  <= {recent_index[FORWARD_DEPTH-2:0], s_index[12]};
    recent_number <= {recent_number[FORWARD_DEPTH-2:0], next_number};
  end

  // cycle 11: the number as of the decision two cycles ahead
  logic [SEQ_NUM_W-1:0] base;
  logic [SEQ_NUM_W-1:0] s12_base;
  logic                 s12_hit_prev;

  always_comb begin
    base = s11_number;
    for (int depth = FORWARD_DEPTH - 1; depth >= 0; depth--) begin
      if (recent_valid[depth] && recent_index[depth] == s_index[11]) begin
        base = recent_number[depth];
      end
    end
  end

  always_ff @(posedge clk) begin
    s12_base <= base;
    s12_hit_prev <= s_op[12] != FRER_OP_NONE && s_index[12] == s_index[11];
  end

  // cycle 12: one cycle of loop through the newest decision
  assign cur_number = s12_hit_prev ? recent_number[0] : s12_base;

  always_comb begin
    next_number = cur_number;
    if (s_op[12] == FRER_OP_WRITE) begin
      next_number = s_value[12];
    end else if (s_op[12] == FRER_OP_FRAME && commit_enable) begin
      next_number = cur_number + 1'b1;
    end
  end

  assign write = clearing || s_op[12] != FRER_OP_NONE;
  assign write_index = clearing ? clear_index : s_index[12];
  assign write_data = clearing ? '0 : next_number;

endmodule
