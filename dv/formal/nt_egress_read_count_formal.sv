module nt_egress_read_count_formal
  import nt_pkg::*;
#(
    parameter int CELLS_PER_BANK = 4,
    localparam int ADDR_W = $clog2(CELLS_PER_BANK),
    localparam int READ_COUNT_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    read_valid,
    input logic [      ADDR_W-1:0] read_addr,
    input logic [             3:0] read_copies,
    input logic [READ_COUNT_W-1:0] read_served,
    input logic [      ADDR_W-1:0] watch_addr
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  logic  free_valid;
  cell_t free_cell;
  logic  clear_done;

  nt_egress_read_count #(
      .CELLS_PER_BANK(CELLS_PER_BANK)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_valid (read_valid),
      .read_cell  (cell_t'(read_addr)),
      .read_copies(read_copies),
      .read_served(read_served),
      .free_valid (free_valid),
      .free_cell  (free_cell),
      .clear_done (clear_done)
  );

  // one watched cell, fixed after reset
  logic [ADDR_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= watch_addr;
    end
  end

  // the copies of the watched cell read so far in its current use, and whether its free is due
  logic                    watched;
  logic                    live_q;
  logic [             3:0] copies_q;
  logic [READ_COUNT_W-1:0] served_q;
  logic                    free_due_q;
  logic [  READ_COUNT_W:0] served_after;
  logic                    last_read;

  assign watched = read_valid && read_addr == watch_q;
  assign served_after = (live_q ? {1'b0, served_q} : '0) + {1'b0, read_served};
  assign last_read = served_after == (READ_COUNT_W + 1)'(read_copies);

  // reads begin after the clear, every read serves at least one copy, and the watched cell keeps
  // its copies through its use, is read by each copy once, and is used again only once freed
  always_comb begin
    if (rst_n) begin
      assume (!read_valid || clear_done);
      if (watched) begin
        assume (read_copies != '0 && read_served != '0);
        assume (!free_due_q);
        assume (!live_q || read_copies == copies_q);
        assume (served_after <= (READ_COUNT_W + 1)'(read_copies));
      end
    end
  end

  logic [1:0] last_read_q;
  logic       watch_free;

  assign watch_free = free_valid && free_cell == cell_t'(watch_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      free_due_q <= 1'b0;
      last_read_q <= '0;
    end else begin
      last_read_q <= {last_read_q[0], watched && last_read};
      if (watched) begin
        live_q   <= !last_read;
        copies_q <= read_copies;
        served_q <= READ_COUNT_W'(served_after);
      end
      if (watched && last_read) begin
        free_due_q <= 1'b1;
      end else if (watch_free) begin
        free_due_q <= 1'b0;
      end
    end
  end

  // the watched cell is freed exactly by the read that serves its last copy, with that read's
  // response two cycles later, and never otherwise
  always @(posedge clk) begin
    if (rst_n) begin
      assert (watch_free == last_read_q[1]);
    end
  end

endmodule
