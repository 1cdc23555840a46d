module nt_stats_family_regs
  import nt_pkg::*;
  import nt_regs_pkg::*;
#(
    parameter int METER_COUNT = 1024
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
           nt_reg_bus_if.device                                                bus,
    output logic                [    FAMILY_NUM-1:0]                           snap_start,
    output logic                [FAMILY_INDEX_W-1:0]                           snap_row,
    input  logic                [    FAMILY_NUM-1:0]                           snap_done,
    input  logic                [    FAMILY_NUM-1:0][FAMILY_CNT_NUM-1:0][63:0] snap_data,
    input  logic                [    FAMILY_NUM-1:0]                           clear_done
);

  localparam logic [9:0] SELECT_WORD = 10'h000;
  localparam logic [9:0] COUNT_WORD = 10'h040;
  localparam int COUNT_WORDS = 2 * FAMILY_CNT_NUM;
  localparam int FAMILY_BIT = 16;
  localparam reg_data_t SELECT_MASK = 32'h0003_1FFF;

  function automatic int family_rows(input logic [1:0] family);
    case (family)
      FAMILY_FILTER: return FILTER_COUNT;
      FAMILY_METER: return METER_COUNT;
      default: return FRER_COUNT;
    endcase
  endfunction

  reg_data_t                            select;
  logic      [FAMILY_CNT_NUM-1:0][63:0] holding;
  logic                                 waiting;
  logic      [               1:0]       wait_family;
  reg_data_t                            merged;
  logic      [               1:0]       merged_family;
  logic                                 merged_ok;
  logic      [               9:0]       wr_word;
  logic      [               9:0]       rd_word;
  logic                                 wr_count;
  logic                                 rd_count;
  logic                                 wr_mapped;
  logic                                 rd_mapped;
  reg_data_t                            rd_value;
  logic                                 start;
  logic                                 done;

  // the two low address bits are ignored
  logic                                 unused_addr;

  assign unused_addr = ^{bus.wr_addr[1:0], bus.rd_addr[1:0]};

  assign wr_word = bus.wr_addr[11:2];
  assign rd_word = bus.rd_addr[11:2];
  assign wr_count = wr_word >= COUNT_WORD && wr_word < COUNT_WORD + 10'(COUNT_WORDS);
  assign rd_count = rd_word >= COUNT_WORD && rd_word < COUNT_WORD + 10'(COUNT_WORDS);

  assign merged = merge_strobe(select, bus.wr_data, bus.wr_strb) & SELECT_MASK;
  assign merged_family = merged[FAMILY_BIT+:2];
  assign merged_ok = 32'(merged[FAMILY_INDEX_W-1:0]) < family_rows(merged_family);

  // a select write copies the row, or loads zeros while the family is being cleared
  assign start = bus.wr_valid && wr_word == SELECT_WORD && merged_ok;
  assign done = waiting && snap_done[wait_family];

  always_comb begin
    snap_start = '0;
    snap_start[merged_family] = start && clear_done[merged_family];
  end

  assign snap_row = merged[FAMILY_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select <= '0;
      holding <= '0;
      waiting <= 1'b0;
      wait_family <= '0;
    end else begin
      if (start) begin
        select <= merged;
        wait_family <= merged_family;
        if (clear_done[merged_family]) begin
          waiting <= 1'b1;
        end else begin
          holding <= '0;
        end
      end
      if (done) begin
        waiting <= 1'b0;
        holding <= snap_data[wait_family];
      end
    end
  end

  // answers
  assign wr_mapped = wr_word == SELECT_WORD ? merged_ok : wr_count;
  assign rd_mapped = rd_word == SELECT_WORD || rd_count;
  assign rd_value  = rd_word == SELECT_WORD ? select : holding[rd_word[3:1]][32*rd_word[0]+:32];

  // a select write is answered once its row is in the holding registers
  nt_reg_bus_ack u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .wr_mapped(wr_mapped),
      .wr_hold  (start && clear_done[merged_family]),
      .wr_done  (done),
      .rd_mapped(rd_mapped),
      .rd_value (rd_value)
  );

endmodule
