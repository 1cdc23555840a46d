module nt_egress_desc_free
  import nt_pkg::*;
#(
    parameter int DESC_COUNT = DESC_PER_PORT,
    localparam int DESC_INDEX_W = $clog2(DESC_COUNT),
    localparam int COUNT_W = DESC_INDEX_W + 1,
    localparam int STASH_DEPTH = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    alloc,
    output logic                    alloc_ok,
    output logic [DESC_INDEX_W-1:0] alloc_index,
    input  logic                    release_valid,
    input  logic [DESC_INDEX_W-1:0] release_index,
    output logic [     COUNT_W-1:0] free_count
);

  // never-used indices
  logic [COUNT_W-1:0] fresh_count;
  logic               fresh_left;

  assign fresh_left = fresh_count != COUNT_W'(DESC_COUNT);

  // freed indices: a RAM fifo behind a two-entry stash
  logic [DESC_INDEX_W-1:0] ram_write_ptr;
  logic [DESC_INDEX_W-1:0] ram_read_ptr;
  logic [     COUNT_W-1:0] ram_count;
  logic                    ram_read;
  logic                    ram_read_pending;
  logic [DESC_INDEX_W-1:0] ram_read_data;
  logic                    ram_write;

  logic [DESC_INDEX_W-1:0] stash            [STASH_DEPTH];
  logic [             1:0] stash_count;
  logic                    stash_pop;
  logic                    direct;
  logic                    bypass;
  logic                    read_kept;
  logic [             1:0] stash_after_pop;

  // An index read from the RAM is handed out as it lands while the stash is empty, so every
  // free index counted can be allocated.
  assign stash_pop = alloc && !fresh_left && stash_count != '0;
  assign bypass = alloc && !fresh_left && stash_count == '0 && ram_read_pending;
  assign read_kept = ram_read_pending && !bypass;
  assign stash_after_pop = stash_count - 2'(stash_pop);

  // a freed index skips the RAM while the RAM is empty and the stash has room
  assign direct = release_valid && ram_count == '0 && !read_kept
      && stash_after_pop < 2'(STASH_DEPTH);
  assign ram_write = release_valid && !direct;
  assign ram_read = ram_count != '0 && (stash_after_pop + 2'(read_kept)) < 2'(STASH_DEPTH);

  assign alloc_ok = fresh_left || stash_count != '0 || ram_read_pending;
  assign alloc_index = fresh_left ? fresh_count[DESC_INDEX_W-1:0]
      : (stash_count != '0 ? stash[0] : ram_read_data);

  nt_ram_1r1w #(
      .DEPTH(DESC_COUNT),
      .WIDTH(DESC_INDEX_W)
  ) u_free_ram (
      .clk            (clk),
      .write_enable   (ram_write),
      .write_addr     (ram_write_ptr),
      .write_data     (release_index),
      .write_all_tiles(1'b0),
      .read_enable    (ram_read),
      .read_addr      (ram_read_ptr),
      .read_data      (ram_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_count <= '0;
      ram_write_ptr <= '0;
      ram_read_ptr <= '0;
      ram_count <= '0;
      ram_read_pending <= 1'b0;
      free_count <= COUNT_W'(DESC_COUNT);
    end else begin
      if (alloc && fresh_left) begin
        fresh_count <= fresh_count + 1'b1;
      end
      if (ram_write) begin
        ram_write_ptr <= ram_write_ptr + 1'b1;
      end
      if (ram_read) begin
        ram_read_ptr <= ram_read_ptr + 1'b1;
      end
      ram_count <= ram_count + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      ram_read_pending <= ram_read;
      free_count <= free_count + COUNT_W'(release_valid) - COUNT_W'(alloc && alloc_ok);
    end
  end

  // stash, shifted toward entry 0
  logic [DESC_INDEX_W-1:0] stash_in;
  logic                    stash_push;

  assign stash_push = direct || read_kept;
  assign stash_in   = read_kept ? ram_read_data : release_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_count <= '0;
    end else begin
      stash_count <= stash_after_pop + 2'(stash_push);
    end
  end

  always_ff @(posedge clk) begin
    if (stash_pop) begin
      stash[0] <= (stash_count == 2'd2) ? stash[1] : stash_in;
    end else if (stash_push && stash_count == 2'd0) begin
      stash[0] <= stash_in;
    end
    if (stash_push && stash_after_pop == 2'd1) begin
      stash[1] <= stash_in;
    end
  end

endmodule
