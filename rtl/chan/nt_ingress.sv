module nt_ingress
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter logic [15:0] ECPRI_UDP_PORT = 16'hAEFE,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1
) (
    input logic              clk,
    input logic              rst_n,
          nt_rx_bus_if.sink  rx,
          nt_wr_done_if.sink wr_done,
          nt_req_if.source   req
);

  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  // Every request is picked within 26 cycles of being made with more than four ports and within
  // 16 with four, and a preemptable channel's requests can come 8 cycles apart after a drop in
  // reassembly, so a third entry is needed above four ports.
  localparam int REQ_QUEUE_DEPTH = (NUM_PORTS > 4) ? 3 : 2;
  localparam int REQ_QUEUE_COUNT_W = $clog2(REQ_QUEUE_DEPTH + 1);

  // arrival time base
  logic [ARRIVAL_W-1:0] cycle_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + ARRIVAL_W'(1);
    end
  end

  // queue state, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CHANNELS-1:0] queue_push;
  logic [NUM_CHANNELS-1:0] queue_full;
  logic [NUM_CHANNELS-1:0][REQ_QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    localparam logic [CHANNEL_W-1:0] CHANNEL = CHANNEL_W'(c);
    localparam logic [PORT_W-1:0] PORT = (c == HOST_CHANNEL) ? PORT_W'(HOST_PORT) : PORT_W'(c / 2);
    localparam logic PREEMPTABLE = (c != HOST_CHANNEL) && (c % 2 == 1);

    logic parse_valid;
    parse_t parse;
    ptp_time_t sop_ts;
    elapsed_t sop_elapsed;
    host_hdr_t sop_host;
    rx_status_t eop_status;
    ingress_req_t entry;
    logic push;
    logic pop;
    logic queue_empty;

    nt_parser #(
        .ECPRI_UDP_PORT(ECPRI_UDP_PORT)
    ) u_parser (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid       (rx.valid[c]),
        .sop         (rx.sop[c]),
        .eop         (rx.eop[c]),
        .data        (rx.data[c]),
        .keep        (rx.keep[c]),
        .result_valid(parse_valid),
        .result      (parse)
    );

    // frame context
    always_ff @(posedge clk) begin
      if (rx.valid[c] && rx.sop[c]) begin
        sop_ts   <= rx.ts[c];
        sop_elapsed <= rx.elapsed[c];
        sop_host <= rx.host[c];
      end
      if (rx.valid[c] && rx.eop[c]) begin
        eop_status <= rx.status[c];
      end
    end

    // request build, one cycle after eop with the frame handle
    always_comb begin
      entry.channel = CHANNEL;
      entry.port = PORT;
      entry.preemptable = PREEMPTABLE;
      entry.arrival = cycle_count + ARRIVAL_W'(1);
      entry.status = eop_status;
      entry.frame = wr_done.frame[c];
      entry.ts = sop_ts;
      entry.elapsed = sop_elapsed;
      entry.host = sop_host;
      entry.parse = parse;
    end

    assign push = parse_valid && makes_request(eop_status);
    assign pop  = req.valid[c] && req.ready[c];

    nt_fifo #(
        .WIDTH($bits(ingress_req_t)),
        .DEPTH(REQ_QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(entry),
        .pop      (pop),
        .pop_data (req.req[c]),
        .empty    (queue_empty),
        .full     (queue_full[c]),
        .count    (queue_count[c])
    );

    assign req.valid[c]  = !queue_empty;
    assign queue_push[c] = push;
  end

endmodule
