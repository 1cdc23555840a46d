module nt_egress_read_count
  import nt_pkg::*;
#(
    parameter int CELLS_PER_BANK = 16384,
    localparam int ADDR_W = $clog2(CELLS_PER_BANK),
    localparam int READ_COUNT_W = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     read_valid,
    input  cell_t                    read_cell,
    input  logic  [             3:0] read_copies,
    input  logic  [READ_COUNT_W-1:0] read_served,
    output logic                     free_valid,
    output cell_t                    free_cell,
    output logic                     clear_done
);

  // post-reset clear, one row of every tile a cycle
  localparam int CLEAR_ROWS = ram_clear_rows(CELLS_PER_BANK);

  logic [ADDR_W-1:0] clear_addr;
  // The tiles take the clear from a copy of !clear_done, so that their write enables add no load
  // to clear_done, which has little slack into the bank grants.
  logic              clearing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_addr <= '0;
      clear_done <= 1'b0;
      clearing   <= 1'b1;
    end else if (!clear_done) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == ADDR_W'(CLEAR_ROWS - 1)) begin
        clear_done <= 1'b1;
        clearing   <= 1'b0;
      end
    end
  end

  // stage 1: count read
  logic                     multi_read;
  logic                     stage1_valid;
  logic                     stage1_multi;
  cell_t                    stage1_cell;
  logic  [             3:0] stage1_copies;
  logic  [READ_COUNT_W-1:0] stage1_served;
  logic  [READ_COUNT_W-1:0] count_read_data;

  assign multi_read = read_valid && read_copies > 4'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_multi <= 1'b0;
    end else begin
      stage1_valid <= read_valid;
      stage1_multi <= multi_read;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      stage1_cell   <= read_cell;
      stage1_copies <= read_copies;
      stage1_served <= read_served;
    end
  end

  // stage 2: add, forwarding last cycle's write of the same cell
  logic                    update_valid;
  logic [      ADDR_W-1:0] update_addr;
  logic [READ_COUNT_W-1:0] update_data;
  logic [READ_COUNT_W-1:0] count_before;
  logic [READ_COUNT_W-1:0] count_after;
  logic                    count_done;
  logic                    last_update_valid;
  logic [      ADDR_W-1:0] last_update_addr;
  logic [READ_COUNT_W-1:0] last_update_data;

  assign count_before = (last_update_valid && last_update_addr == ADDR_W'(stage1_cell))
      ? last_update_data : count_read_data;
  assign count_after = count_before + stage1_served;
  assign count_done = count_after == stage1_copies;
  assign update_valid = stage1_valid && stage1_multi;
  assign update_addr = ADDR_W'(stage1_cell);
  assign update_data = count_done ? '0 : count_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_update_valid <= 1'b0;
    end else begin
      last_update_valid <= update_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      last_update_addr <= update_addr;
      last_update_data <= update_data;
    end
  end

  nt_ram_1r1w #(
      .DEPTH(CELLS_PER_BANK),
      .WIDTH(READ_COUNT_W)
  ) u_count_ram (
      .clk            (clk),
      .write_enable   (update_valid || !clear_done),
      .write_addr     (clear_done ? update_addr : clear_addr),
      .write_data     (clear_done ? update_data : '0),
      .write_all_tiles(clearing),
      .read_enable    (multi_read),
      .read_addr      (ADDR_W'(read_cell)),
      .read_data      (count_read_data)
  );

  // stage 3: free with the read response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= stage1_valid && (!stage1_multi || count_done);
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      free_cell <= stage1_cell;
    end
  end

endmodule
