module nt_egress_desc_free_formal
  import nt_pkg::*;
#(
    localparam int COUNT_W = DESC_W + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              alloc,
    input logic              release_valid,
    input logic [DESC_W-1:0] release_index
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  logic               alloc_ok;
  logic [ DESC_W-1:0] alloc_index;
  logic [COUNT_W-1:0] free_count;

  nt_egress_desc_free u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc),
      .alloc_ok     (alloc_ok),
      .alloc_index  (alloc_index),
      .release_valid(release_valid),
      .release_index(release_index),
      .free_count   (free_count)
  );

  // indices held by the queue
  logic [DESC_PER_PORT-1:0] held_q;
  logic [      COUNT_W-1:0] held_count_q;
  logic                     taken;

  assign taken = alloc && alloc_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      held_count_q <= '0;
    end else begin
      if (release_valid) begin
        held_q[release_index] <= 1'b0;
      end
      if (taken) begin
        held_q[alloc_index] <= 1'b1;
      end
      held_count_q <= held_count_q + COUNT_W'(taken) - COUNT_W'(release_valid);
    end
  end

  // the queue gives back only an index it holds
  always_comb begin
    if (rst_n && release_valid) begin
      assume (held_q[release_index]);
    end
  end

  // an index handed out is free, the count is exact, and a free index can always be handed out
  always @(posedge clk) begin
    if (rst_n) begin
      if (alloc_ok) begin
        assert (!held_q[alloc_index]);
      end
      assert (free_count == COUNT_W'(DESC_PER_PORT) - held_count_q);
      if (free_count != '0) begin
        assert (alloc_ok);
      end
    end
  end

  // Every index is held or in exactly one part of the list: the never-used range, the RAM fifo,
  // the RAM read in flight or the stash. These assertions are the invariant that makes the
  // properties above inductive.
  logic [COUNT_W-1:0] fresh_count;
  logic [COUNT_W-1:0] ram_count;
  logic [ DESC_W-1:0] ram_read_ptr;
  logic               ram_read_pending;
  logic [ DESC_W-1:0] ram_read_data;
  logic [        1:0] stash_count;
  logic [ DESC_W-1:0] fifo_entry       [DESC_PER_PORT];
  logic [ DESC_W-1:0] stash_entry      [            2];

  assign fresh_count = u_free.fresh_count;
  assign ram_count = u_free.ram_count;
  assign ram_read_ptr = u_free.ram_read_ptr;
  assign ram_read_pending = u_free.ram_read_pending;
  assign ram_read_data = u_free.ram_read_data;
  assign stash_count = u_free.stash_count;
  assign stash_entry[0] = u_free.stash[0];
  assign stash_entry[1] = u_free.stash[1];

  for (genvar i = 0; i < DESC_PER_PORT; i++) begin : g_fifo
    assign fifo_entry[i] = u_free.u_free_ram.g_flops.mem[i];
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (held_count_q == COUNT_W'($countones(held_q)));
      assert (fresh_count <= COUNT_W'(DESC_PER_PORT));
      assert (ram_count <= COUNT_W'(DESC_PER_PORT));
      assert (3'(stash_count) + 3'(ram_read_pending) <= 3'd2);
      assert (ram_count == '0 || stash_count != '0 || ram_read_pending);
      assert (u_free.ram_write_ptr == ram_read_ptr + DESC_W'(ram_count));
      for (int i = 0; i < DESC_PER_PORT; i++) begin
        logic [COUNT_W+1:0] places;
        places = (COUNT_W + 2)'(held_q[i]) + (COUNT_W + 2)'(COUNT_W'(i) >= fresh_count)
            + (COUNT_W + 2)'(ram_read_pending && ram_read_data == DESC_W'(i))
            + (COUNT_W + 2)'(stash_count != '0 && stash_entry[0] == DESC_W'(i))
            + (COUNT_W + 2)'(stash_count == 2'd2 && stash_entry[1] == DESC_W'(i));
        for (int p = 0; p < DESC_PER_PORT; p++) begin
          places = places + (COUNT_W + 2)'(COUNT_W'(p) < ram_count
              && fifo_entry[ram_read_ptr + DESC_W'(p)] == DESC_W'(i));
        end
        assert (places == (COUNT_W + 2)'(1));
      end
    end
  end

endmodule
