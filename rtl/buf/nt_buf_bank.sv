module nt_buf_bank
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_LINES = 9,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int BANK_CELLS = POOL_CELLS / NUM_BANKS,
    localparam int BANK_CELL_W = $clog2(BANK_CELLS)
) (
    input logic clk,
    input logic rst_n,

    input logic        [NUM_LINES-1:0] write_valid,
    input cell_write_t [NUM_LINES-1:0] write_entry,

    input  logic                    read_valid,
    input  logic  [BANK_CELL_W-1:0] read_cell,
    output logic                    rsp_valid,
    output logic  [  CELL_BITS-1:0] rsp_data,
    output cell_t                   rsp_link
);

  // the lines write in fixed slots, at most one a cycle
  logic                   data_write;
  logic [BANK_CELL_W-1:0] data_addr;
  logic [  CELL_BITS-1:0] data_in;
  logic                   link_write;
  logic [BANK_CELL_W-1:0] link_addr;
  logic [BANK_CELL_W-1:0] link_in;

  always_comb begin
    data_write = write_valid != '0;
    data_addr = '0;
    data_in = '0;
    link_write = 1'b0;
    link_addr = '0;
    link_in = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (write_valid[l]) begin
        data_addr |= write_entry[l].index[BANK_CELL_W-1:0];
        data_in |= write_entry[l].data;
        link_write |= write_entry[l].link_valid;
        link_addr |= write_entry[l].link_cell[BANK_CELL_W-1:0];
        link_in |= write_entry[l].index[BANK_CELL_W-1:0];
      end
    end
  end

  // reads answer two cycles after the request
  logic                   read_valid_q;
  logic [  CELL_BITS-1:0] data_out;
  logic [BANK_CELL_W-1:0] link_out;

  nt_ram_1r1w #(
      .DEPTH(BANK_CELLS),
      .WIDTH(CELL_BITS)
  ) u_data (
      .clk            (clk),
      .write_enable   (data_write),
      .write_addr     (data_addr),
      .write_data     (data_in),
      .write_all_tiles(1'b0),
      .read_enable    (read_valid),
      .read_addr      (read_cell),
      .read_data      (data_out)
  );

  nt_ram_1r1w #(
      .DEPTH(BANK_CELLS),
      .WIDTH(BANK_CELL_W)
  ) u_link (
      .clk            (clk),
      .write_enable   (link_write),
      .write_addr     (link_addr),
      .write_data     (link_in),
      .write_all_tiles(1'b0),
      .read_enable    (read_valid),
      .read_addr      (read_cell),
      .read_data      (link_out)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
      rsp_valid <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      rsp_data <= data_out;
      rsp_link <= cell_t'(link_out);
    end
  end

endmodule
