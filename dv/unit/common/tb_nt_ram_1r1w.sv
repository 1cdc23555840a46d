module tb_nt_ram_1r1w;

  parameter int DEPTH = 256;
  parameter int WIDTH = 8;

  localparam int ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam int TILE_DEPTH = nt_pkg::RAM_TILE_DEPTH;
  localparam int CLEAR_ROWS = nt_pkg::ram_clear_rows(DEPTH);
  localparam int RANDOM_CYCLES = 20_000;

  logic              clk = 1'b0;
  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              write_all_tiles;
  logic              read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;

  always #1 clk = !clk;

  nt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk            (clk),
      .write_enable   (write_enable),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .write_all_tiles(write_all_tiles),
      .read_enable    (read_enable),
      .read_addr      (read_addr),
      .read_data      (read_data)
  );

  // model, with the entries written since the start
  logic        [WIDTH-1:0] model             [DEPTH];
  bit                      known             [DEPTH];
  logic        [WIDTH-1:0] expect_data;
  bit                      expect_valid;
  int unsigned             errors = 0;
  int unsigned             reads_checked = 0;

  function automatic logic [WIDTH-1:0] random_data();
    logic [((WIDTH + 31) / 32) * 32-1:0] value;
    for (int word = 0; word < (WIDTH + 31) / 32; word++) value[word*32+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  // the read takes the contents before this cycle's write
  task automatic step();
    @(posedge clk);
    if (expect_valid) begin
      reads_checked++;
      if (read_data !== expect_data) begin
        errors++;
        if (errors < 10) $error("read data %h, expected %h", read_data, expect_data);
      end
    end
    expect_valid = read_enable && known[read_addr];
    expect_data  = model[read_addr];
    if (write_enable) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (write_all_tiles ? index % TILE_DEPTH == int'(write_addr) % TILE_DEPTH :
            index == int'(write_addr)) begin
          model[index] = write_data;
          known[index] = 1'b1;
        end
      end
    end
  endtask

  task automatic drive(bit write, bit all, int address, logic [WIDTH-1:0] data, bit read,
                       int read_address);
    @(negedge clk);
    write_enable = write;
    write_all_tiles = all;
    write_addr = ADDR_W'(address);
    write_data = data;
    read_enable = read;
    read_addr = ADDR_W'(read_address);
  endtask

  initial begin
    write_enable = 1'b0;
    write_all_tiles = 1'b0;
    write_addr = '0;
    write_data = '0;
    read_enable = 1'b0;
    read_addr = '0;
    expect_valid = 1'b0;
    for (int index = 0; index < DEPTH; index++) known[index] = 1'b0;

    fork
      forever step();
    join_none

    // a clear of one row of every tile a cycle leaves every entry known
    for (int row = 0; row < CLEAR_ROWS; row++) begin
      drive(1'b1, 1'b1, row, WIDTH'(row + 1), 1'b0, 0);
    end
    drive(1'b0, 1'b0, 0, '0, 1'b0, 0);
    @(negedge clk);
    for (int index = 0; index < DEPTH; index++) begin
      if (!known[index]) begin
        errors++;
        $error("entry %0d not written by the clear", index);
      end
    end

    // every entry read back after the clear
    for (int index = 0; index < DEPTH; index++) begin
      drive(1'b0, 1'b0, 0, '0, 1'b1, index);
    end

    // plain writes, writes to every tile and reads, the same address often
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      int address;
      int read_address;
      bit write;
      bit all;
      bit read;
      address = $urandom_range(DEPTH - 1);
      read_address = ($urandom_range(3) == 0) ? address : $urandom_range(DEPTH - 1);
      write = $urandom_range(1) == 1;
      all = $urandom_range(7) == 0;
      read = $urandom_range(3) != 0;
      drive(write, all, address, random_data(), read, read_address);
    end
    drive(1'b0, 1'b0, 0, '0, 1'b0, 0);
    repeat (2) @(negedge clk);

    $display("tb_nt_ram_1r1w: %0d entries of %0d bits, %0d reads checked, %0d errors", DEPTH,
             WIDTH, reads_checked, errors);
    if (errors != 0 || reads_checked < DEPTH) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
