module nt_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    localparam int ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              write_all_tiles,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // arrays above this size map to tiles of the PDK's register file macro
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int TILE_DEPTH = nt_pkg::RAM_TILE_DEPTH;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int TILE_COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (TILE_ROWS <= 2) ? 1 : $clog2(TILE_ROWS);
  localparam int ROW_SLOTS = 1 << ROW_W;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops
    // a read of the address written in the same cycle returns the old contents
    logic [WIDTH-1:0] mem[DEPTH];

    // with write_all_tiles, every entry in the addressed row of the tile mapping is written
    if (DEPTH > TILE_DEPTH) begin : g_rows
      always_ff @(posedge clk) begin
        if (write_enable && write_all_tiles) begin
          for (int index = 0; index < DEPTH; index++) begin
            if (TILE_ADDR_W'(index) == write_addr[TILE_ADDR_W-1:0]) begin
              mem[index] <= write_data;
            end
          end
        end else if (write_enable) begin
          mem[write_addr] <= write_data;
        end
      end
    end else begin : g_one_row
      // one row of tiles, where a write to every tile is a plain write
      logic unused_write_all;
      assign unused_write_all = write_all_tiles;

      always_ff @(posedge clk) begin
        if (write_enable) begin
          mem[write_addr] <= write_data;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= mem[read_addr];
      end
    end
  end else begin : g_tiles
    logic [ TILE_ADDR_W-1:0]                                    tile_write_addr;
    logic [ TILE_ADDR_W-1:0]                                    tile_read_addr;
    logic [       ROW_W-1:0]                                    write_row;
    logic [       ROW_W-1:0]                                    read_row;
    logic [       ROW_W-1:0]                                    read_row_q;
    logic [TILE_COLUMNS*TILE_WIDTH-1:0]                         write_wide;
    logic [   ROW_SLOTS-1:0][TILE_COLUMNS*TILE_WIDTH-1:0]       row_data;

    if (DEPTH > TILE_DEPTH) begin : g_split
      assign tile_write_addr = write_addr[TILE_ADDR_W-1:0];
      assign tile_read_addr = read_addr[TILE_ADDR_W-1:0];
      assign write_row = ROW_W'(write_addr[ADDR_W-1:TILE_ADDR_W]);
      assign read_row = ROW_W'(read_addr[ADDR_W-1:TILE_ADDR_W]);
    end else if (DEPTH == TILE_DEPTH) begin : g_full_row
      assign tile_write_addr = write_addr;
      assign tile_read_addr = read_addr;
      assign write_row = '0;
      assign read_row = '0;
    end else begin : g_part_row
      assign tile_write_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, write_addr};
      assign tile_read_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, read_addr};
      assign write_row = '0;
      assign read_row = '0;
    end

    always_comb begin
      write_wide = '0;
      write_wide[WIDTH-1:0] = write_data;
    end

    // the row of the last read selects the output until the next read
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_enable && read_row == ROW_W'(row)),
            .raddr_in (tile_read_addr),
            .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (write_enable && (write_all_tiles || write_row == ROW_W'(row))),
            .waddr_in (tile_write_addr),
            .wdata_in (write_wide[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end

    // rows past the last tile read as zero
    for (genvar row = TILE_ROWS; row < ROW_SLOTS; row++) begin : g_no_row
      assign row_data[row] = '0;
    end

    assign read_data = row_data[read_row_q][WIDTH-1:0];
  end

endmodule
