// One-port RAM wrapper at its ports, against the rule of the microarchitecture document (section
// One-port RAM): with enable high and write low the addressed word is on read_data in the next cycle;
// with both high write_data is stored and read_data keeps its value; with enable low nothing is stored
// and read_data keeps its value, whatever write is.
module tb_nt_ram_1rw;

  parameter int DEPTH = 100;
  parameter int WIDTH = 37;

  localparam int ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam int RANDOM_CYCLES = 20_000;

  logic              clk = 1'b0;
  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  always #1 clk = !clk;

  nt_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
  );

  // model, with the entries written since the start
  logic        [WIDTH-1:0] model                    [DEPTH];
  bit                      known                    [DEPTH];
  logic        [WIDTH-1:0] expect_data;
  bit                      expect_valid = 1'b0;
  bit                      expect_read = 1'b0;
  int unsigned             errors = 0;
  int unsigned             reads_checked = 0;
  int unsigned             writes_held = 0;
  int unsigned             idles_held = 0;
  int unsigned             disabled_writes = 0;

  function automatic logic [WIDTH-1:0] random_data();
    logic [((WIDTH + 31) / 32) * 32-1:0] value;
    for (int word = 0; word < (WIDTH + 31) / 32; word++) value[word*32+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  // One cycle: at the falling edge read_data shows the rising edge before it, so the expectation of
  // the last cycle is checked, then this cycle's inputs are driven and its expectation is formed.
  task automatic cycle(bit en, bit wr, int address, logic [WIDTH-1:0] data);
    @(negedge clk);
    if (expect_valid && read_data !== expect_data) begin
      errors++;
      if (errors < 10) begin
        $error("read_data %h, expected %h (%s)", read_data, expect_data,
               expect_read ? "read" : "held");
      end
    end
    enable = en;
    write = wr;
    addr = ADDR_W'(address);
    write_data = data;
    if (en && !wr) begin
      // a read of an entry never written returns unknown contents, which the next cycles then hold
      expect_valid = known[address];
      expect_read = 1'b1;
      expect_data = model[address];
      if (known[address]) reads_checked++;
    end else begin
      // a write or a disabled cycle holds read_data, whatever value it had
      expect_valid = 1'b1;
      expect_read = 1'b0;
      expect_data = read_data;
      if (en) writes_held++;
      else idles_held++;
    end
    if (en && wr) begin
      model[address] = data;
      known[address] = 1'b1;
    end
    if (!en && wr) disabled_writes++;
  endtask

  initial begin
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    write_data = '0;
    for (int index = 0; index < DEPTH; index++) known[index] = 1'b0;

    // disabled cycles before any write, with write high and low
    for (int index = 0; index < 8; index++) cycle(1'b0, index[0], index % DEPTH, random_data());

    // every entry written, read_data held across the writes
    for (int index = 0; index < DEPTH; index++) cycle(1'b1, 1'b1, index, random_data());

    // every entry read back in order, then in reverse, each just after a disabled write of its inverse
    for (int index = 0; index < DEPTH; index++) cycle(1'b1, 1'b0, index, '0);
    for (int index = DEPTH - 1; index >= 0; index--) begin
      cycle(1'b0, 1'b1, index, ~model[index]);
      cycle(1'b1, 1'b0, index, '0);
    end

    // writes, reads and disabled cycles at random, the address of the cycle before often again
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      int address;
      address = ($urandom_range(3) == 0) ? int'(addr) : $urandom_range(DEPTH - 1);
      cycle($urandom_range(3) != 0, $urandom_range(1) == 1, address, random_data());
    end

    // last, every entry read back once more
    for (int index = 0; index < DEPTH; index++) cycle(1'b1, 1'b0, index, '0);
    cycle(1'b0, 1'b0, 0, '0);
    cycle(1'b0, 1'b0, 0, '0);

    $display("tb_nt_ram_1rw: %0d entries of %0d bits, %0d reads checked, %0d errors", DEPTH, WIDTH,
             reads_checked, errors);
    $display("tb_nt_ram_1rw: read_data held over %0d writes and %0d disabled cycles, %0d with write high",
             writes_held, idles_held, disabled_writes);
    if (errors != 0 || reads_checked < 3 * DEPTH || writes_held < DEPTH || disabled_writes < DEPTH) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
