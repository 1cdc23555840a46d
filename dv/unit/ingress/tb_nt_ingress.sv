module tb_nt_ingress #(
    parameter int NUM_PORTS = 8
);
  import nt_pkg::*;

  localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1;
  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  localparam int RUN_CYCLES = 60000;
  localparam int RESET_CYCLE = RUN_CYCLES / 2;
  localparam int WATCHDOG_CYCLES = RUN_CYCLES + 2000;
  localparam int MAX_REPORTS = 20;
  localparam int QUEUE_DEPTH = (NUM_PORTS > 4) ? 3 : 2;

  logic clk;
  logic rst_n;

  nt_rx_bus_if #(.N(NUM_CHANNELS)) rx ();
  nt_wr_done_if #(.N(NUM_CHANNELS)) wr_done ();
  nt_req_if #(.N(NUM_CHANNELS)) requests ();

  nt_ingress #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rx     (rx.sink),
      .wr_done(wr_done.sink),
      .req    (requests.source)
  );

  nt_common_bind common_binds ();
  nt_ingress_bind ingress_binds ();
  nt_ingress_capture_bind capture_binds ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned num_errors;
  int unsigned num_requests;
  int unsigned num_runts;
  int unsigned num_forced;

  // arrival counter as the specification states it
  logic [ARRIVAL_W-1:0] arrival_now;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    arrival_now <= rst_n ? arrival_now + 1'b1 : '0;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic fail(input string text);
    num_errors++;
    if (num_errors <= MAX_REPORTS) begin
      $display("cycle %0d: %s", cycle, text);
    end
  endtask

  // channel drivers
  typedef struct {
    int          length;
    int          beat;
    logic [47:0] da;
    logic [47:0] sa;
    ptp_time_t   ts;
    host_hdr_t   host;
    rx_status_t  status;
  } frame_state_t;

  frame_state_t active[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] in_frame;
  logic [NUM_CHANNELS-1:0] pending_push;
  ingress_req_t pending_req[NUM_CHANNELS];
  ingress_req_t expected[NUM_CHANNELS][$];

  logic [NUM_CHANNELS-1:0] next_valid;
  logic [NUM_CHANNELS-1:0][63:0] next_data;
  logic [NUM_CHANNELS-1:0][7:0] next_keep;
  logic [NUM_CHANNELS-1:0] next_sop;
  logic [NUM_CHANNELS-1:0] next_eop;
  rx_status_t [NUM_CHANNELS-1:0] next_status;
  ptp_time_t [NUM_CHANNELS-1:0] next_ts;
  host_hdr_t [NUM_CHANNELS-1:0] next_host;
  logic [NUM_CHANNELS-1:0] next_done;
  frame_t [NUM_CHANNELS-1:0] next_frame;
  logic [NUM_CHANNELS-1:0] next_ready;

  function automatic frame_state_t new_frame(input int channel);
    frame_state_t frame;
    int choice = $urandom_range(99);
    frame.length = (choice < 10) ? $urandom_range(63, 1) : $urandom_range(300, 64);
    frame.beat = 0;
    frame.da = {$urandom(), 16'($urandom())};
    frame.sa = {$urandom(), 16'($urandom())};
    frame.ts = '{sec: {16'($urandom()), $urandom()}, ns: $urandom()};
    frame.host = (channel == HOST_CHANNEL) ? host_hdr_t'($urandom()) : '0;
    frame.status.length = LEN_W'(frame.length);
    if (frame.length < 60 && channel != HOST_CHANNEL && $urandom_range(3) != 0) begin
      frame.status.err = RX_RUNT;
    end else if (choice >= 90) begin
      frame.status.err = rx_err_e'($urandom_range(7));
    end else begin
      frame.status.err = RX_OK;
    end
    return frame;
  endfunction

  function automatic logic [63:0] frame_word(input frame_state_t frame);
    logic [63:0] word = {$urandom(), $urandom()};
    if (frame.beat == 0) begin
      word[47:0] = {
        frame.da[7:0],
        frame.da[15:8],
        frame.da[23:16],
        frame.da[31:24],
        frame.da[39:32],
        frame.da[47:40]
      };
      word[63:48] = {frame.sa[39:32], frame.sa[47:40]};
    end else if (frame.beat == 1) begin
      word[31:0] = {frame.sa[7:0], frame.sa[15:8], frame.sa[23:16], frame.sa[31:24]};
    end
    return word;
  endfunction

  function automatic logic [7:0] word_keep(input frame_state_t frame);
    int bytes = frame.length - 8 * frame.beat;
    return (bytes >= 8) ? 8'hFF : 8'((1 << bytes) - 1);
  endfunction

  task automatic compare_request(input int channel);
    ingress_req_t got;
    ingress_req_t want;
    got  = requests.req[channel];
    want = expected[channel][0];
    if (got.channel != want.channel || got.port != want.port || got.preemptable != want.preemptable)
      fail($sformatf(
           "channel %0d: request channel/port/preemptable %0d/%0d/%0b",
           channel,
           got.channel,
           got.port,
           got.preemptable
           ));
    if (got.arrival != want.arrival)
      fail($sformatf("channel %0d: arrival %0d, expected %0d", channel, got.arrival, want.arrival));
    if (got.status != want.status || got.frame != want.frame)
      fail($sformatf("channel %0d: status or frame handle differs", channel));
    if (got.ts != want.ts || got.host != want.host)
      fail($sformatf("channel %0d: timestamp or host header differs", channel));
    if (want.status.length >= 12 && (got.parse.da != want.parse.da
        || got.parse.sa != want.parse.sa))
      fail($sformatf(
           "channel %0d: da/sa %h/%h, expected %h/%h",
           channel,
           got.parse.da,
           got.parse.sa,
           want.parse.da,
           want.parse.sa
           ));
  endtask

  // monitor and model at the clock edge; stimulus changes mid-cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame = '0;
      pending_push = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) expected[c].delete();
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        // request outputs against the model
        if (requests.valid[c] != (expected[c].size() != 0)) begin
          fail($sformatf(
               "channel %0d: request valid %0b with %0d expected",
               c,
               requests.valid[c],
               expected[c].size()
               ));
        end else if (requests.valid[c]) begin
          compare_request(c);
        end
        if (requests.valid[c] && requests.ready[c] && expected[c].size() != 0) begin
          void'(expected[c].pop_front());
          num_requests++;
        end

        // a request built last cycle is visible from the next one
        if (pending_push[c]) begin
          pending_req[c].frame   = wr_done.frame[c];
          pending_req[c].arrival = arrival_now + 1'b1;
          expected[c].push_back(pending_req[c]);
          pending_push[c] = 1'b0;
        end
        if (rx.valid[c] && rx.eop[c]) begin
          if (rx.status[c].err != RX_RUNT && rx.status[c].length >= 60) begin
            pending_push[c] = 1'b1;
            pending_req[c] = '0;
            pending_req[c].channel = CHANNEL_W'(c);
            pending_req[c].port = (c == HOST_CHANNEL) ? PORT_W'(HOST_PORT) : PORT_W'(c / 2);
            pending_req[c].preemptable = (c != HOST_CHANNEL) && (c % 2 == 1);
            pending_req[c].status = rx.status[c];
            pending_req[c].ts = active[c].ts;
            pending_req[c].host = active[c].host;
            pending_req[c].parse.da = active[c].da;
            pending_req[c].parse.sa = active[c].sa;
          end else begin
            num_runts++;
          end
        end
      end
    end

    // next cycle's stimulus
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int occupancy;
      next_valid[c] = 1'b0;
      next_sop[c] = 1'b0;
      next_eop[c] = 1'b0;
      next_data[c] = {$urandom(), $urandom()};
      next_keep[c] = 8'($urandom());
      next_status[c] = rx_status_t'($urandom());
      next_ts[c] = '{sec: {16'($urandom()), $urandom()}, ns: $urandom()};
      next_host[c] = host_hdr_t'($urandom());
      next_done[c] = rst_n && rx.valid[c] && rx.eop[c];
      next_frame[c] = frame_t'({$urandom(), $urandom(), $urandom()});
      if (rst_n && cycle > 4 && $urandom_range(99) < 70) begin
        if (!in_frame[c]) begin
          active[c] = new_frame(c);
          in_frame[c] = 1'b1;
          next_sop[c] = 1'b1;
          next_ts[c] = active[c].ts;
          next_host[c] = active[c].host;
        end
        next_valid[c] = 1'b1;
        next_data[c]  = frame_word(active[c]);
        next_keep[c]  = word_keep(active[c]);
        if (8 * (active[c].beat + 1) >= active[c].length) begin
          next_eop[c] = 1'b1;
          next_status[c] = active[c].status;
          in_frame[c] = 1'b0;
        end
        active[c].beat++;
      end

      // the arbiter: random picks, rare in every other phase of 2,000 cycles so that queues
      // fill, and a forced pick whenever a request could meet a full queue
      occupancy = expected[c].size() + int'(pending_push[c]);
      next_ready[c] = $urandom_range(99) < (((cycle / 2000) % 2 == 0) ? 25 : 3);
      if (occupancy >= QUEUE_DEPTH) begin
        num_forced += int'(!next_ready[c]);
        next_ready[c] = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    rx.valid <= next_valid;
    rx.data <= next_data;
    rx.keep <= next_keep;
    rx.sop <= next_sop & next_valid;
    rx.eop <= next_eop & next_valid;
    rx.status <= next_status;
    rx.ts <= next_ts;
    rx.host <= next_host;
    wr_done.valid <= next_done;
    wr_done.frame <= next_frame;
    requests.ready <= next_ready;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (RESET_CYCLE) @(posedge clk);

    // reset in mid-traffic
    @(negedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (RUN_CYCLES - RESET_CYCLE) @(posedge clk);

    if (num_errors != 0) begin
      $fatal(1, "tb_nt_ingress: %0d errors", num_errors);
    end
    if (num_requests < 1000 || num_runts == 0 || num_forced == 0) begin
      $fatal(1, "tb_nt_ingress: too little traffic (%0d requests, %0d runts, %0d forced picks)",
             num_requests, num_runts, num_forced);
    end
    $display("tb_nt_ingress: %0d channels, %0d requests checked, %0d runts, %0d forced picks",
             NUM_CHANNELS, num_requests, num_runts, num_forced);
    $finish;
  end

endmodule
