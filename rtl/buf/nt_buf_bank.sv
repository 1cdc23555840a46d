module nt_buf_bank
  import nt_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_CHANNELS = 17,
    parameter int BANK = 0,
    localparam int BANK_CELLS = TOTAL_CELLS / NUM_BANKS,
    localparam int BANK_CELL_W = $clog2(BANK_CELLS)
) (
    input logic clk,
    input logic rst_n,

    input  logic  [NUM_CHANNELS-1:0]                head_valid,
    input  logic  [NUM_CHANNELS-1:0][   BANK_W-1:0] head_bank,
    input  logic  [NUM_CHANNELS-1:0][CELL_BITS-1:0] head_data,
    input  cell_t [NUM_CHANNELS-1:0]                head_cell,
    input  logic  [NUM_CHANNELS-1:0]                head_link_valid,
    input  cell_t [NUM_CHANNELS-1:0]                head_link_cell,
    input  logic  [NUM_CHANNELS-1:0]                next_valid,
    input  logic  [NUM_CHANNELS-1:0][   BANK_W-1:0] next_bank,
    input  logic  [NUM_CHANNELS-1:0][CELL_BITS-1:0] next_data,
    input  cell_t [NUM_CHANNELS-1:0]                next_cell,
    input  logic  [NUM_CHANNELS-1:0]                next_link_valid,
    input  cell_t [NUM_CHANNELS-1:0]                next_link_cell,
    output logic  [NUM_CHANNELS-1:0]                write_grant,

    input  logic                    read_valid,
    input  logic  [BANK_CELL_W-1:0] read_cell,
    output logic                    rsp_valid,
    output logic  [  CELL_BITS-1:0] rsp_data,
    output cell_t                   rsp_link
);

  // each channel offers its head or the entry behind it, never both to one bank
  logic [NUM_CHANNELS-1:0] offer_head;
  logic [NUM_CHANNELS-1:0] offer_next;
  logic [NUM_CHANNELS-1:0] write_req;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_offer
    assign offer_head[c] = head_valid[c] && head_bank[c] == BANK_W'(BANK);
    assign offer_next[c] = next_valid[c] && next_bank[c] == BANK_W'(BANK);
  end

  assign write_req = offer_head | offer_next;

  // one cell write and one link write a cycle
  logic                   data_write;
  logic [BANK_CELL_W-1:0] data_addr;
  logic [  CELL_BITS-1:0] data_in;
  logic                   link_write;
  logic [BANK_CELL_W-1:0] link_addr;
  logic [BANK_CELL_W-1:0] link_in;

  nt_buf_arb #(
      .N(NUM_CHANNELS)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (write_req),
      .advance(1'b1),
      .grant  (write_grant)
  );

  always_comb begin
    data_write = write_req != '0;
    data_addr = '0;
    data_in = '0;
    link_write = 1'b0;
    link_addr = '0;
    link_in = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (write_grant[c] && offer_next[c]) begin
        data_addr |= next_cell[c][BANK_CELL_W-1:0];
        data_in |= next_data[c];
        link_write |= next_link_valid[c];
        link_addr |= next_link_cell[c][BANK_CELL_W-1:0];
        link_in |= next_cell[c][BANK_CELL_W-1:0];
      end else if (write_grant[c]) begin
        data_addr |= head_cell[c][BANK_CELL_W-1:0];
        data_in |= head_data[c];
        link_write |= head_link_valid[c];
        link_addr |= head_link_cell[c][BANK_CELL_W-1:0];
        link_in |= head_cell[c][BANK_CELL_W-1:0];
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
      .clk         (clk),
      .write_enable(data_write),
      .write_addr  (data_addr),
      .write_data  (data_in),
      .read_enable (read_valid),
      .read_addr   (read_cell),
      .read_data   (data_out)
  );

  nt_ram_1r1w #(
      .DEPTH(BANK_CELLS),
      .WIDTH(BANK_CELL_W)
  ) u_link (
      .clk         (clk),
      .write_enable(link_write),
      .write_addr  (link_addr),
      .write_data  (link_in),
      .read_enable (read_valid),
      .read_addr   (read_cell),
      .read_data   (link_out)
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
