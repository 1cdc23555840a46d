module nt_buffer
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int POOL_CELLS = TOTAL_CELLS,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int BANK_CELL_W = $clog2(POOL_CELLS / NUM_BANKS),
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1,
    localparam int NUM_LINES = NUM_PORTS + 1,
    localparam int LINE_QUEUE_DEPTH = (NUM_BANKS == 2) ? 3 : 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  cfg_t                cfg,
           nt_rx_bus_if.sink    rx,
           nt_wr_done_if.source wr_done,
           nt_verdict_if.sink   verdict,
           nt_admit_if.server   admit,
    input  port_mask_t          desc_avail,
           nt_bank_rd_if.server bank_rd,
           nt_free_if.sink      free,
           nt_credit_if.sink    credit,
    output logic                clear_done
);

  // the free lists wrap their RAM pointers, so a bank holds a power of two of cells
  if (POOL_CELLS < 4096 || POOL_CELLS > TOTAL_CELLS || (POOL_CELLS & (POOL_CELLS - 1)) != 0)
  begin : g_bad_pool
    $error("POOL_CELLS must be a power of two in 4096 to TOTAL_CELLS");
  end

  // channel to bank wiring
  logic [NUM_CHANNELS-1:0][NUM_BANKS-1:0] refill_req;
  logic [NUM_BANKS-1:0][NUM_CHANNELS-1:0] refill_valid;
  cell_t [NUM_BANKS-1:0] refill_cell;
  logic [NUM_BANKS-1:0][CELL_COUNT_W-1:0] free_count;
  logic [NUM_BANKS-1:0][BANK_W-1:0] best_bank;

  logic [NUM_CHANNELS-1:0][NUM_BANKS-1:0] room;
  logic [NUM_CHANNELS-1:0][1:0] push_valid;
  logic [NUM_CHANNELS-1:0][1:0][BANK_W-1:0] push_bank;
  cell_write_t [NUM_CHANNELS-1:0][1:0] push_entry;
  logic [NUM_LINES-1:0][NUM_BANKS-1:0] line_write_valid;
  cell_write_t [NUM_LINES-1:0][NUM_BANKS-1:0] line_write_entry;

  logic [NUM_CHANNELS-1:0] ret_valid;
  logic [NUM_CHANNELS-1:0][BANK_W-1:0] ret_bank;
  cell_t [NUM_CHANNELS-1:0] ret_cell;
  logic [NUM_CHANNELS-1:0] ret_grant;
  logic [NUM_BANKS-1:0][NUM_CHANNELS-1:0] bank_ret_req;
  logic [NUM_BANKS-1:0][NUM_CHANNELS-1:0] bank_ret_grant;

  logic [NUM_CHANNELS-1:0] verdict_valid;

  // cell writers
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_write
    logic [NUM_BANKS-1:0] refill_valid_c;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_wire
      assign refill_valid_c[b]  = refill_valid[b][c];
      assign bank_ret_req[b][c] = ret_valid[c] && ret_bank[c] == BANK_W'(b);
    end

    always_comb begin
      ret_grant[c] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        ret_grant[c] |= bank_ret_grant[b][c];
      end
    end

    assign verdict_valid[c] = verdict.valid && verdict.result.channel == CHANNEL_W'(c);

    nt_buf_write #(
        .NUM_BANKS(NUM_BANKS),
        .CHANNEL  (c)
    ) u_write (
        .clk            (clk),
        .rst_n          (rst_n),
        .beat_valid     (rx.valid[c]),
        .beat_data      (rx.data[c]),
        .beat_keep      (rx.keep[c]),
        .beat_sop       (rx.sop[c]),
        .beat_eop       (rx.eop[c]),
        .beat_err       (makes_request(rx.status[c]) ? rx.status[c].err : RX_RUNT),
        .best_bank      (best_bank),
        .refill_req     (refill_req[c]),
        .refill_valid   (refill_valid_c),
        .refill_cell    (refill_cell),
        .room           (room[c]),
        .push_valid     (push_valid[c]),
        .push_bank      (push_bank[c]),
        .push_entry     (push_entry[c]),
        .done_valid     (wr_done.valid[c]),
        .done_frame     (wr_done.frame[c]),
        .verdict_valid  (verdict_valid[c]),
        .verdict_enqueue(verdict.result.enqueue),
        .ret_valid      (ret_valid[c]),
        .ret_bank       (ret_bank[c]),
        .ret_cell       (ret_cell[c]),
        .ret_grant      (ret_grant[c])
    );
  end

  // receive lines: a port's two channels, or the host channel, write in their own bank slots
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    localparam int FirstChannel = 2 * l;
    localparam int Inputs = (l == NUM_PORTS) ? 1 : 2;

    nt_buf_line #(
        .NUM_BANKS  (NUM_BANKS),
        .NUM_LINES  (NUM_LINES),
        .LINE       (l),
        .NUM_INPUTS (Inputs),
        .QUEUE_DEPTH(LINE_QUEUE_DEPTH)
    ) u_line (
        .clk        (clk),
        .rst_n      (rst_n),
        .beat_valid (rx.valid[FirstChannel+:Inputs]),
        .push_valid (push_valid[FirstChannel+:Inputs]),
        .push_bank  (push_bank[FirstChannel+:Inputs]),
        .push_entry (push_entry[FirstChannel+:Inputs]),
        .room       (room[FirstChannel+:Inputs]),
        .write_valid(line_write_valid[l]),
        .write_entry(line_write_entry[l])
    );
  end

  // banks and their free lists
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_CHANNELS-1:0] refill_req_b;
    logic [NUM_LINES-1:0] write_valid_b;
    cell_write_t [NUM_LINES-1:0] write_entry_b;

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
      assign refill_req_b[c] = refill_req[c][b];
    end

    for (genvar l = 0; l < NUM_LINES; l++) begin : g_line_wire
      assign write_valid_b[l] = line_write_valid[l][b];
      assign write_entry_b[l] = line_write_entry[l][b];
    end

    nt_buf_bank #(
        .NUM_BANKS (NUM_BANKS),
        .NUM_LINES (NUM_LINES),
        .POOL_CELLS(POOL_CELLS)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .write_valid(write_valid_b),
        .write_entry(write_entry_b),
        .read_valid (bank_rd.req_valid[b]),
        .read_cell  (bank_rd.req_cell[b][BANK_CELL_W-1:0]),
        .rsp_valid  (bank_rd.rsp_valid[b]),
        .rsp_data   (bank_rd.rsp_data[b]),
        .rsp_link   (bank_rd.rsp_link[b])
    );

    nt_buf_free #(
        .NUM_BANKS   (NUM_BANKS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .POOL_CELLS  (POOL_CELLS)
    ) u_free (
        .clk         (clk),
        .rst_n       (rst_n),
        .free_valid  (free.valid[b]),
        .free_cell   (free.cell_index[b]),
        .ret_req     (bank_ret_req[b]),
        .ret_cell    (ret_cell),
        .ret_grant   (bank_ret_grant[b]),
        .refill_req  (refill_req_b),
        .refill_valid(refill_valid[b]),
        .refill_cell (refill_cell[b]),
        .free_count  (free_count[b]),
        .hold_read   (bank_rd.hold[b])
    );
  end

  nt_buf_balance #(
      .NUM_BANKS(NUM_BANKS)
  ) u_balance (
      .clk       (clk),
      .rst_n     (rst_n),
      .free_count(free_count),
      .best_bank (best_bank)
  );

  nt_buf_admit #(
      .NUM_PORTS (NUM_PORTS),
      .POOL_CELLS(POOL_CELLS)
  ) u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .req_valid     (admit.req_valid),
      .req_dest      (admit.req_dest),
      .req_class     (admit.req_class),
      .req_cells     (admit.req_cells),
      .req_first_bank(admit.req_first_bank),
      .rsp_valid     (admit.rsp_valid),
      .rsp_admit     (admit.rsp_admit),
      .desc_avail    (desc_avail),
      .credit_valid  (credit.valid),
      .credit_class  (credit.tclass),
      .credit_cells  (credit.cells),
      .free_valid    (free.valid)
  );

  // the free lists start from their never-used counters, so no RAM is cleared and
  // the buffer is ready once every channel holds its spare cells
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_done <= 1'b0;
    end else if (refill_req == '0) begin
      clear_done <= 1'b1;
    end
  end

endmodule
