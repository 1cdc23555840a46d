module nt_regs_port
  import nt_pkg::*;
  import nt_regs_pkg::*;
#(
    parameter port_cfg_t RESET_CFG = PORT_CFG_RESET
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         wr_enable,
    input  port_offset_t wr_offset,
    input  reg_data_t    wr_data,
    input  reg_strb_t    wr_strb,
    input  port_offset_t rd_offset,
    input  logic         link_fault,
    output port_cfg_t    cfg,
    output reg_data_t    rd_data
);

  localparam int CELLS_PAD_W = REG_DATA_W - CELL_COUNT_W;
  localparam int CLASS_SEL_W = $clog2(NUM_CLASSES);

  port_cfg_t cfg_q;

  reg_data_t ctrl_word;
  reg_data_t vlan_word;
  reg_data_t max_frame_word;
  reg_data_t pcp_class_word;
  reg_data_t preempt_word;
  reg_data_t max_cells_word;
  reg_data_t [NUM_CLASSES-1:0] class_min_word;
  reg_data_t [NUM_CLASSES-1:0] class_max_word;

  logic [CLASS_SEL_W-1:0] wr_class;
  logic [CLASS_SEL_W-1:0] rd_class;

  // register views, reserved bits zero
  assign ctrl_word = {
    22'd0,
    cfg_q.trap_link_local,
    cfg_q.trap_ptp,
    2'd0,
    cfg_q.accept_types,
    cfg_q.ingress_filter,
    cfg_q.learn_enable,
    cfg_q.tx_enable,
    cfg_q.rx_enable
  };
  assign vlan_word = {17'd0, cfg_q.default_pcp, cfg_q.pvid};
  assign max_frame_word = {{(REG_DATA_W - LEN_W) {1'b0}}, cfg_q.max_frame};
  assign pcp_class_word = {8'd0, cfg_q.pcp_to_class};
  assign preempt_word = {24'd0, cfg_q.preemptable_classes};
  assign max_cells_word = {{CELLS_PAD_W{1'b0}}, cfg_q.port_max_cells};

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_word
    assign class_min_word[c] = {{CELLS_PAD_W{1'b0}}, cfg_q.class_min_cells[c]};
    assign class_max_word[c] = {{CELLS_PAD_W{1'b0}}, cfg_q.class_max_cells[c]};
  end

  assign wr_class = wr_offset[2+:CLASS_SEL_W];
  assign rd_class = rd_offset[2+:CLASS_SEL_W];

  // writes
  // the merged word is wider than the fields of any one register
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    reg_data_t merged;
    if (!rst_n) begin
      cfg_q <= RESET_CFG;
    end else if (wr_enable) begin
      casez (wr_offset)
        PORT_CTRL: begin
          merged = merge_strobe(ctrl_word, wr_data, wr_strb);
          cfg_q.rx_enable <= merged[0];
          cfg_q.tx_enable <= merged[1];
          cfg_q.learn_enable <= merged[2];
          cfg_q.ingress_filter <= merged[3];
          cfg_q.accept_types <= merged[5:4];
          cfg_q.trap_ptp <= merged[8];
          cfg_q.trap_link_local <= merged[9];
        end
        PORT_VLAN: begin
          merged = merge_strobe(vlan_word, wr_data, wr_strb);
          cfg_q.pvid <= merged[VID_W-1:0];
          cfg_q.default_pcp <= merged[14:12];
        end
        PORT_MAX_FRAME: begin
          merged = merge_strobe(max_frame_word, wr_data, wr_strb);
          cfg_q.max_frame <= merged[LEN_W-1:0];
        end
        PORT_RX_TS_OFFSET: cfg_q.rx_ts_offset <= merge_strobe(cfg_q.rx_ts_offset, wr_data, wr_strb);
        PORT_TX_TS_OFFSET: cfg_q.tx_ts_offset <= merge_strobe(cfg_q.tx_ts_offset, wr_data, wr_strb);
        PORT_PCP_CLASS: begin
          merged = merge_strobe(pcp_class_word, wr_data, wr_strb);
          cfg_q.pcp_to_class <= merged[NUM_CLASSES*CLASS_W-1:0];
        end
        PORT_PREEMPT_CLASSES: begin
          merged = merge_strobe(preempt_word, wr_data, wr_strb);
          cfg_q.preemptable_classes <= merged[NUM_CLASSES-1:0];
        end
        PORT_MAX_CELLS: begin
          merged = merge_strobe(max_cells_word, wr_data, wr_strb);
          cfg_q.port_max_cells <= merged[CELL_COUNT_W-1:0];
        end
        8'b010?_??00: begin
          merged = merge_strobe(class_min_word[wr_class], wr_data, wr_strb);
          cfg_q.class_min_cells[wr_class] <= merged[CELL_COUNT_W-1:0];
        end
        8'b011?_??00: begin
          merged = merge_strobe(class_max_word[wr_class], wr_data, wr_strb);
          cfg_q.class_max_cells[wr_class] <= merged[CELL_COUNT_W-1:0];
        end
        default: ;
      endcase
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = cfg_q;

  // reads
  always_comb begin
    casez (rd_offset)
      PORT_CTRL: rd_data = ctrl_word;
      PORT_VLAN: rd_data = vlan_word;
      PORT_MAX_FRAME: rd_data = max_frame_word;
      PORT_RX_TS_OFFSET: rd_data = cfg_q.rx_ts_offset;
      PORT_TX_TS_OFFSET: rd_data = cfg_q.tx_ts_offset;
      PORT_PCP_CLASS: rd_data = pcp_class_word;
      PORT_PREEMPT_CLASSES: rd_data = preempt_word;
      PORT_STATUS: rd_data = {31'd0, link_fault};
      PORT_MAX_CELLS: rd_data = max_cells_word;
      8'b010?_??00: rd_data = class_min_word[rd_class];
      8'b011?_??00: rd_data = class_max_word[rd_class];
      default: rd_data = '0;
    endcase
  end

endmodule
