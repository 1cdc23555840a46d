module nt_stats_check
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int ROWS = 144,
    parameter int ROW_W = 8,
    parameter int ACC_W = 21,
    parameter int ACC_COUNT_W = 8,
    parameter int ACC_BYTES_W = 21,
    parameter int SWEEP_BOUND = 192
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input port_cnt_ev_t [MAX_DEST-1:0]                              events,
    input logic         [MAX_DEST-1:0][PORT_CNT_NUM-1:0][ACC_W-1:0] acc,
    input logic                                                     sweep_issue,
    input logic         [   ROW_W-1:0]                              sweep_row,
    input logic                                                     req_valid,
    input logic                                                     req_ready,
    input logic                                                     rsp_valid,
    input logic                                                     clear_done
);

  localparam int AGE_W = $clog2(SWEEP_BOUND + 2);
  localparam port_mask_t PORT_PRESENT = port_mask_t'((1 << NUM_PORTS) - 1)
      | (port_mask_t'(1) << HOST_PORT);

  logic read_open;

  // the byte counters carry no pulse of their own, and absent ports report nothing
  logic unused_events;
  always_comb begin
    unused_events = 1'b0;
    for (int p = 0; p < MAX_DEST; p++) begin
      unused_events ^= events[p].inc[CNT_RX_BYTES] ^ events[p].inc[CNT_TX_BYTES];
      if (!PORT_PRESENT[p]) begin
        unused_events ^= ^events[p] ^ ^acc[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
    end else if (req_valid && req_ready) begin
      read_open <= 1'b1;
    end else if (rsp_valid) begin
      read_open <= 1'b0;
    end
  end

  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> !read_open);

  rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> read_open);

  sweep_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_row < ROW_W'(ROWS));

  clear_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) clear_done |=> clear_done);

  // every row is swept within the bound, and no accumulator wraps in between
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int P = r / PORT_CNT_NUM;
    localparam int N = r % PORT_CNT_NUM;
    localparam bit BYTES = N == int'(CNT_RX_BYTES) || N == int'(CNT_TX_BYTES);
    localparam int WIDTH = BYTES ? ACC_BYTES_W : ACC_COUNT_W;

    logic             visit;
    logic [AGE_W-1:0] age;

    assign visit = sweep_issue && sweep_row == ROW_W'(r);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age <= '0;
      end else if (visit) begin
        age <= AGE_W'(1);
      end else if (age <= AGE_W'(SWEEP_BOUND)) begin
        age <= age + 1'b1;
      end
    end

    sweep_bound :
    assert property (@(posedge clk) disable iff (!rst_n) age <= AGE_W'(SWEEP_BOUND));

    if (PORT_PRESENT[P]) begin : g_present
      logic [ACC_W:0] increment;
      logic [ACC_W:0] next_value;

      if (N == int'(CNT_RX_BYTES)) begin : g_rx_bytes
        assign increment = events[P].inc[CNT_RX_FRAMES] ? (ACC_W + 1)'(events[P].rx_bytes) : '0;
      end else if (N == int'(CNT_TX_BYTES)) begin : g_tx_bytes
        assign increment = events[P].inc[CNT_TX_FRAMES] ? (ACC_W + 1)'(events[P].tx_bytes) : '0;
      end else begin : g_count
        assign increment = (ACC_W + 1)'(events[P].inc[N]);
      end

      assign next_value = (visit ? '0 : {1'b0, acc[P][N]}) + increment;

      accumulator_fits :
      assert property (@(posedge clk) disable iff (!rst_n) next_value < (ACC_W + 1)'(1 << WIDTH));
    end
  end

endmodule
