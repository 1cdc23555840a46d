module tb_nt_egress;
  import nt_pkg::*;

  parameter int NUM_PORTS = 8;
  parameter int RANDOM_FRAMES = 3000;
  parameter int GCL_DEPTH = 64;
  parameter int POOL_CELLS = TOTAL_CELLS;
  parameter int DESC_COUNT = DESC_PER_PORT;

  localparam int NUM_BANKS = NUM_PORTS / 2;
  localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1;
  localparam int HOST_CHANNEL = 2 * NUM_PORTS;
  // urgency key width of the bank arbitration
  localparam int KEY_W = 8;
  localparam int CELLS_PER_BANK = POOL_CELLS / NUM_BANKS;
  localparam int INIT_CYCLES = ((CELLS_PER_BANK < 128) ? CELLS_PER_BANK : 128) + 16;
  localparam int SOP_LATENCY_LIMIT = 10;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int DRAIN_LIMIT = 200_000;
  localparam int DRAIN_QUIET = 8;
  localparam int MIN_GAP = 2;
  // the MAC decides its earliest start 2 cycles after its last slot, which follows the eop beat
  // at once or after the padding of a frame under 60 bytes
  localparam int EOP_TO_SOP_LIMIT = 2;
  localparam int MIN_FRAME_BYTES = 60;
  // the first reads of an express frame on an idle port wait for no other read; the buffer model
  // never holds a bank, which the latency budget allows for once
  localparam int FIRST_WAIT_LIMIT = 0;
  // cycles the idle port is left alone before a round, past the block's idle time
  localparam int IDLE_WAIT = 24;
  // frames a port queues for each size of the strip scenario
  localparam int STRIP_FRAMES = 40;
  // frames a line queues in each round of the third-cell, boundary and pop gap scenarios, and
  // fresh frames sent to the idle port in each pop gap round
  localparam int THIRD_FRAMES = 8;
  localparam int BOUNDARY_FRAMES = 40;
  localparam int POP_GAP_FRAMES = 40;
  localparam int POP_GAP_FRESH = 24;

  // one frame and its copies
  class frame_c;
    int unsigned id;
    int unsigned length;
    byte unsigned data[];
    desc_t desc;
    port_mask_t dest;
    tclass_t tclass[MAX_DEST];
    longint unsigned enq_cycle;
    int unsigned cells;
  endclass

  logic clk;
  logic rst_n;
  cfg_t cfg;
  port_mask_t desc_avail;
  port_mask_t link_fault;
  port_cnt_ev_t [MAX_DEST-1:0] cnt_ev;
  logic clear_done;

  nt_time_if time_now ();
  nt_enq_if enq ();
  nt_bank_rd_if #(.NB(NUM_BANKS)) bank_rd ();
  nt_free_if #(.NB(NUM_BANKS)) cell_free ();
  nt_credit_if #(.N(NUM_CHANNELS)) credit ();
  nt_stream_bus_if #(.N(NUM_CHANNELS)) tx ();

  // scheduler and editor registers, left idle here
  nt_reg_bus_if sched_bus ();
  assign sched_bus.wr_valid = 1'b0;
  assign sched_bus.wr_addr = '0;
  assign sched_bus.wr_data = '0;
  assign sched_bus.wr_strb = '0;
  assign sched_bus.rd_valid = 1'b0;
  assign sched_bus.rd_addr = '0;
  nt_reg_bus_if edit_bus ();
  assign edit_bus.wr_valid = 1'b0;
  assign edit_bus.wr_addr = '0;
  assign edit_bus.wr_data = '0;
  assign edit_bus.wr_strb = '0;
  assign edit_bus.rd_valid = 1'b0;
  assign edit_bus.rd_addr = '0;
  logic [MAX_PORTS-1:0] hold_request;
  // no gate list runs here, so the ports' preemption state changes no pick
  nt_mm_pkg::preempt_state_t [MAX_PORTS-1:0] preempt_state;

  assign preempt_state = '0;
  logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] irq_event;

  nt_egress #(
      .NUM_PORTS (NUM_PORTS),
      .GCL_DEPTH (GCL_DEPTH),
      .POOL_CELLS(POOL_CELLS),
      .DESC_COUNT(DESC_COUNT)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (clear_done),
      .cfg       (cfg),
      .time_in   (time_now.sink),
      .enq       (enq.sink),
      .desc_avail(desc_avail),
      .bank_rd   (bank_rd.client),
      .free      (cell_free.source),
      .credit    (credit.source),
      .tx        (tx.source),
      .link_fault(link_fault),
      .preempt_state(preempt_state),
      .sched_bus (sched_bus.device),
      .edit_bus  (edit_bus.device),
      .hold_request(hold_request),
      .irq_event (irq_event),
      .cnt_ev    (cnt_ev),
      .clear_done(clear_done)
  );

  nt_egress_bind binds ();
  nt_sched_bind sched_binds ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint unsigned cycle;
  int unsigned errors;

  // a loop bound held in a variable keeps the simulator from unrolling the per-channel checks
  int channel_count = NUM_CHANNELS;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // channel and port helpers
  function automatic int channel_dest(int r);
    return (r == HOST_CHANNEL) ? HOST_PORT : r / 2;
  endfunction

  function automatic bit channel_preemptable(int r);
    return r != HOST_CHANNEL && r % 2 == 1;
  endfunction

  function automatic bit dest_exists(int q);
    return q < NUM_PORTS || q == HOST_PORT;
  endfunction

  function automatic bit class_on_channel(int r, int c);
    if (r == HOST_CHANNEL) begin
      return 1'b1;
    end
    return cfg.port[channel_dest(r)].preemptable_classes[c] == channel_preemptable(r);
  endfunction

  // buffer model: per-bank cells with links, answering reads 2 cycles later

  logic        [CELL_BITS-1:0]                mem_data        [NUM_BANKS] [CELLS_PER_BANK];
  cell_t                                      mem_link        [NUM_BANKS] [CELLS_PER_BANK];
  bit                                         mem_used        [NUM_BANKS] [CELLS_PER_BANK];
  int unsigned                                free_list       [NUM_BANKS] [             $];
  int unsigned                                cells_in_use;
  int unsigned                                cells_allocated;
  int unsigned                                cells_freed;
  int unsigned                                bank_reads;

  logic        [NUM_BANKS-1:0]                rsp_valid_pipe  [        2];
  logic        [NUM_BANKS-1:0][CELL_BITS-1:0] rsp_data_pipe   [        2];
  cell_t       [NUM_BANKS-1:0]                rsp_link_pipe   [        2];

  task automatic reset_memory();
    cells_in_use = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_list[b].delete();
      for (int i = 0; i < CELLS_PER_BANK; i++) begin
        mem_used[b][i] = 1'b0;
        free_list[b].push_back(i);
      end
    end
  endtask

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      automatic int unsigned cell_number = int'(bank_rd.req_cell[b]);
      rsp_valid_pipe[0][b] <= bank_rd.req_valid[b];
      rsp_valid_pipe[1][b] <= rsp_valid_pipe[0][b];
      rsp_data_pipe[1][b]  <= rsp_data_pipe[0][b];
      rsp_link_pipe[1][b]  <= rsp_link_pipe[0][b];
      if (rst_n && bank_rd.req_valid[b]) begin
        bank_reads++;
        if (cell_number >= CELLS_PER_BANK || !mem_used[b][cell_number]) begin
          fail($sformatf("bank %0d read of free cell %0d", b, cell_number));
        end
        rsp_data_pipe[0][b] <= mem_data[b][cell_number];
        rsp_link_pipe[0][b] <= mem_link[b][cell_number];
      end else begin
        rsp_data_pipe[0][b] <= {(CELL_BITS / 32) {$urandom}};
        rsp_link_pipe[0][b] <= cell_t'($urandom);
      end
    end
  end

  assign bank_rd.rsp_valid = rsp_valid_pipe[1];
  assign bank_rd.rsp_data  = rsp_data_pipe[1];
  assign bank_rd.rsp_link  = rsp_link_pipe[1];
  // the buffer model never asks for a cycle without a read
  assign bank_rd.hold = '0;

  // frees: a cell freed once, then poisoned and reused first
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (cell_free.valid[b]) begin
          automatic int unsigned cell_number = int'(cell_free.cell_index[b]);
          if (cell_number >= CELLS_PER_BANK || !mem_used[b][cell_number]) begin
            fail($sformatf("bank %0d cell %0d freed while free", b, cell_number));
          end else begin
            mem_used[b][cell_number] = 1'b0;
            mem_data[b][cell_number] = {(CELL_BITS / 32) {$urandom}};
            mem_link[b][cell_number] = cell_t'($urandom);
            free_list[b].push_front(cell_number);
            cells_in_use--;
            cells_freed++;
          end
        end
      end
    end
  end

  // reference queues

  frame_c      frames          [int unsigned];
  int unsigned model_queue     [MAX_DEST]     [NUM_CLASSES] [$];
  int unsigned expect_credit   [MAX_DEST]     [NUM_CLASSES];
  int unsigned got_credit      [MAX_DEST]     [NUM_CLASSES];
  int unsigned credit_events;
  int unsigned copies_enqueued;
  int unsigned copies_sent;
  int unsigned drop_events     [MAX_DEST];
  int unsigned drops_seen      [MAX_DEST];
  int unsigned next_id;
  int unsigned max_sop_latency;
  int unsigned sop_latency     [NUM_CHANNELS];
  bit          check_latency;
  bit          check_priority;
  bit          allow_skips;
  // edit overrides of the R-TAG scenarios
  bit          strip_all;
  bit          rtag_kept;
  int unsigned stripped_measured;
  bit          stack_test;
  bit          stack_rtag_in;
  bit          stack_insert;
  bit          force_pop;

  function automatic int unsigned cells_of(int unsigned length);
    return (length + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic bit cells_available(int fb, int unsigned cells);
    int unsigned need[NUM_BANKS];
    for (int b = 0; b < NUM_BANKS; b++) need[b] = 0;
    for (int unsigned k = 0; k < cells; k++) need[(fb+k)%NUM_BANKS]++;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (free_list[b].size() < need[b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // builds a frame in the buffer model and its descriptor
  function automatic frame_c make_frame(int unsigned length, int fb, port_mask_t dest, bit no_edit);
    frame_c f = new();
    int at = 12;
    bit stacked;
    int unsigned bank_of[$];
    int unsigned index_of[$];
    f.id = next_id++;
    f.length = length;
    f.cells = cells_of(length);
    f.dest = dest;
    f.data = new[length];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    f.desc = '0;
    f.desc.edit = edit_t'({($bits(edit_t) + 31) / 32{$urandom}});
    f.desc.edit.no_edit = no_edit && !force_pop;
    f.desc.edit.tagged_in = force_pop ? 1'b1 : 1'($urandom);
    // every port removes the tag
    if (force_pop) f.desc.edit.untagged = '1;
    // an S-tag and a C-tag in a quarter of the frames without a C-tag at byte 12, so that a push
    // leaves three tags ahead of the R-TAG
    stacked = !f.desc.edit.tagged_in && $urandom_range(3) == 0;
    if (rtag_kept) f.desc.edit.rtag_strip = '0;
    if (strip_all) begin
      f.desc.edit.no_edit = 1'b0;
      f.desc.edit.rtag_in = 1'b1;
      f.desc.edit.rtag_insert = '0;
      f.desc.edit.rtag_strip = '1;
    end
    if (stack_test) begin
      f.desc.edit.no_edit = 1'b0;
      f.desc.edit.tagged_in = 1'b0;
      f.desc.edit.untagged = '0;
      f.desc.edit.rtag_in = stack_rtag_in;
      f.desc.edit.rtag_insert = stack_insert ? '1 : '0;
      f.desc.edit.rtag_strip = '1;
      stacked = 1'b1;
    end
    if (f.desc.edit.tagged_in) begin
      f.data[12] = 8'h81;
      f.data[13] = 8'h00;
      at = 16;
    end else if (stacked) begin
      f.data[12] = 8'h88;
      f.data[13] = 8'hA8;
      f.data[16] = 8'h81;
      f.data[17] = 8'h00;
      at = 20;
    end
    // no stray TPID or R-TAG type after the tags; a received R-TAG where the parser finds one
    f.data[at] = 8'h08;
    if (f.desc.edit.rtag_in) begin
      f.data[at] = 8'hF1;
      f.data[at+1] = 8'hC1;
      f.data[at+2] = 8'h00;
      f.data[at+3] = 8'h00;
    end
    for (int unsigned k = 0; k < f.cells; k++) begin
      int b = (fb + k) % NUM_BANKS;
      bank_of.push_back(b);
      index_of.push_back(free_list[b].pop_front());
      mem_used[b][index_of[k]] = 1'b1;
      cells_in_use++;
      cells_allocated++;
    end
    for (int unsigned k = 0; k < f.cells; k++) begin
      logic [CELL_BITS-1:0] cell_data = '0;
      for (int i = 0; i < CELL_BYTES; i++) begin
        if (k * CELL_BYTES + i < length) cell_data[8*i+:8] = f.data[k*CELL_BYTES+i];
      end
      mem_data[bank_of[k]][index_of[k]] = cell_data;
      mem_link[bank_of[k]][index_of[k]] = (k + NUM_BANKS < f.cells)
          ? cell_t'(index_of[k+NUM_BANKS]) : cell_t'($urandom);
    end
    for (int b = 0; b < MAX_BANKS; b++) f.desc.frame.first_cell[b] = cell_t'($urandom);
    for (int unsigned k = 0; k < f.cells && k < NUM_BANKS; k++) begin
      f.desc.frame.first_cell[bank_of[k]] = cell_t'(index_of[k]);
    end
    f.desc.frame.first_bank = BANK_W'(fb);
    f.desc.frame.cells = FRAME_CELLS_W'(f.cells);
    f.desc.length = LEN_W'(length);
    f.desc.copies = 4'($countones(dest));
    f.desc.src_port = PORT_W'($urandom_range(8));
    f.desc.ts.sec = 48'({$urandom, $urandom});
    f.desc.ts.ns = f.id;
    frames[f.id] = f;
    return f;
  endfunction

  // expected frame at port q after the VLAN edit
  function automatic void edited_frame(frame_c f, int q, ref byte unsigned out[$]);
    edit_t e = f.desc.edit;
    bit pass = q == HOST_PORT || e.no_edit;
    bit out_tagged = !e.untagged[q];
    bit pushed = !pass && !e.tagged_in && out_tagged;
    byte unsigned tag[4];
    tag[0] = 8'h81;
    tag[1] = 8'h00;
    tag[2] = {e.pcp, e.dei, e.vid[11:8]};
    tag[3] = e.vid[7:0];
    out.delete();
    for (int i = 0; i < f.length; i++) out.push_back(f.data[i]);
    if (pass) return;
    if (e.tagged_in && out_tagged) begin
      for (int i = 0; i < 4; i++) out[12+i] = tag[i];
    end else if (e.tagged_in) begin
      for (int i = 0; i < 4; i++) out.delete(12);
    end else if (out_tagged) begin
      for (int i = 3; i >= 0; i--) out.insert(12, tag[i]);
    end
    rtag_edit(e, q, pushed, out);
  endfunction

  // R-TAG insert, rewrite or strip after at most two VLAN tags, or three after a push
  function automatic void rtag_edit(edit_t e, int q, bit pushed, ref byte unsigned out[$]);
    int at = 12;
    bit found;
    for (int k = 0; k < (pushed ? 3 : 2); k++) begin
      if ({out[at], out[at+1]} == 16'h8100 || {out[at], out[at+1]} == 16'h88A8) at += 4;
    end
    found = {out[at], out[at+1]} == 16'hF1C1;
    if (e.rtag_insert[q] && found) begin
      out[at+4] = e.seq_num[15:8];
      out[at+5] = e.seq_num[7:0];
    end else if (e.rtag_insert[q]) begin
      out.insert(at, e.seq_num[7:0]);
      out.insert(at, e.seq_num[15:8]);
      out.insert(at, 8'h00);
      out.insert(at, 8'h00);
      out.insert(at, 8'hC1);
      out.insert(at, 8'hF1);
    end else if (e.rtag_strip[q] && found) begin
      for (int i = 0; i < 6; i++) out.delete(at);
    end
  endfunction

  // enqueue

  task automatic enqueue(frame_c f, bit ignore_avail);
    int tries = 0;
    while (!ignore_avail) begin
      bit ok = 1'b1;
      for (int q = 0; q < MAX_DEST; q++) begin
        if (f.dest[q] && !desc_avail[q]) ok = 1'b0;
      end
      if (ok) break;
      @(negedge clk);
      tries++;
      if (tries > DRAIN_LIMIT) begin
        fail("enqueue waited too long for a descriptor");
        return;
      end
    end
    drive_enqueue(f);
    @(negedge clk);
    enq.valid = 1'b0;
    enq.dest  = '0;
  endtask

  function automatic void drive_enqueue(frame_c f);
    enq.valid = 1'b1;
    enq.dest  = f.dest;
    enq.desc  = f.desc;
    for (int q = 0; q < MAX_DEST; q++) enq.tclass[q] = f.tclass[q];
    f.enq_cycle = cycle;
    for (int q = 0; q < MAX_DEST; q++) begin
      if (f.dest[q]) begin
        model_queue[q][f.tclass[q]].push_back(f.id);
        expect_credit[q][f.tclass[q]] += f.cells;
        copies_enqueued++;
      end
    end
  endfunction

  // MACs: the express and preemptable MAC of a port share the line, the express
  // one first; the line idles MIN_GAP or more cycles after every eop, and no frame starts
  // without its permit or during a link fault

  logic        [NUM_CHANNELS-1:0] mac_in_frame;
  logic        [NUM_CHANNELS-1:0] mac_underrun;
  int unsigned                    line_gap     [MAX_DEST];
  logic        [    MAX_DEST-1:0] line_stall;
  int unsigned                    stall_percent[MAX_DEST];
  int unsigned                    extra_gap;
  int unsigned                    underruns;

  always_comb begin
    tx.ready = '0;
    for (int q = 0; q < MAX_DEST; q++) begin
      if (dest_exists(q) && line_gap[q] == 0) begin
        automatic int e = (q == HOST_PORT) ? HOST_CHANNEL : 2 * q;
        automatic int p = 2 * q + 1;
        automatic bit line_open = !line_stall[q] && !link_fault[q];
        if (mac_in_frame[e]) begin
          tx.ready[e] = 1'b1;
        end else if (line_open && tx.valid[e] && tx.sop[e] && tx.start_ok[e]) begin
          tx.ready[e] = 1'b1;
        end else if (q != HOST_PORT && mac_in_frame[p]) begin
          tx.ready[p] = 1'b1;
        end else if (q != HOST_PORT && line_open && tx.valid[p] && tx.sop[p] && tx.start_ok[p])
        begin
          tx.ready[p] = 1'b1;
        end
      end
    end
  end

  // Read figures of the directed scenarios, from the readers' own signals: the urgent grants of a
  // frame's third cell counted to the beat in which its editor first needs the cell (one beat
  // before its first word when the tag is popped), and the rank of every last cell at its grant.
  localparam int MIN_WORDS_AHEAD = 4;
  localparam int NO_FIGURE = 1_000_000;
  int unsigned third_grants      [2];
  int          third_fewest      [2];
  int unsigned third_at_limit    [2];
  int unsigned last_grants;
  int          last_fewest_rank;
  int unsigned next_grants;
  int          next_fewest_rank;

  function automatic void clear_read_figures();
    for (int p = 0; p < 2; p++) begin
      third_grants[p] = 0;
      third_fewest[p] = NO_FIGURE;
      third_at_limit[p] = 0;
    end
    last_grants = 0;
    last_fewest_rank = NO_FIGURE;
    next_grants = 0;
    next_fewest_rank = NO_FIGURE;
  endfunction

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_read_figures
    always @(posedge clk) begin
      if (rst_n) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (dut.g_channel[r].u_channel.u_reader.grant[b] && !dut.g_channel[r].u_channel.u_reader.read_discard
              && dut.g_channel[r].u_channel.u_reader.frame_count != 2'd0
              && dut.g_channel[r].u_channel.u_reader.read_base == dut.g_channel[r].u_channel.u_reader.frame_entry[0].base
              && dut.g_channel[r].u_channel.u_reader.req_key[b][KEY_W-1-:2] == 2'b01) begin
            automatic int popped = int'(dut.g_channel[r].u_channel.u_reader.head_pop);
            automatic int need = 4 * int'(8'(dut.g_channel[r].u_channel.u_reader.read_base
                + dut.g_channel[r].u_channel.u_reader.next_cell[b]
                - dut.g_channel[r].u_channel.u_reader.frame_entry[0].base))
                - (dut.g_channel[r].u_channel.in_frame ? int'(dut.g_channel[r].u_channel.u_reader.word_index) : 0)
                - popped;
            automatic int rank = int'(dut.g_channel[r].u_channel.u_reader.req_key[b][KEY_W-3:1]);
            if (dut.g_channel[r].u_channel.u_reader.next_cell[b] == 2) begin
              third_grants[popped]++;
              if (need < third_fewest[popped]) third_fewest[popped] = need;
              if (need == MIN_WORDS_AHEAD) third_at_limit[popped]++;
            end
            if (dut.g_channel[r].u_channel.u_reader.last_cell[b]
                && !dut.g_channel[r].u_channel.u_reader.start_cell[b]) begin
              last_grants++;
              if (rank < last_fewest_rank) last_fewest_rank = rank;
            end
          end
          // the first cells of the frame behind one that its MAC is sending
          if (dut.g_channel[r].u_channel.u_reader.grant[b] && !dut.g_channel[r].u_channel.u_reader.read_discard
              && dut.g_channel[r].u_channel.u_reader.frame_count != 2'd0
              && dut.g_channel[r].u_channel.u_reader.read_base != dut.g_channel[r].u_channel.u_reader.frame_entry[0].base
              && dut.g_channel[r].u_channel.u_reader.start_cell[b] && dut.g_channel[r].u_channel.in_frame
              && !dut.g_channel[r].u_channel.held) begin
            automatic int rank = int'(dut.g_channel[r].u_channel.u_reader.req_key[b][KEY_W-3:1]);
            next_grants++;
            if (rank < next_fewest_rank) next_fewest_rank = rank;
          end
        end
      end
    end
  end

  function automatic string figure(int value);
    return value == NO_FIGURE ? "none" : $sformatf("%0d", value);
  endfunction

  function automatic void report_read_figures(string name);
    $display(
        "%s: third cells %0d urgent grants, fewest %s words ahead of the editor's need, %0d at %0d; popped %0d, fewest %s, %0d at %0d",
        name, third_grants[0], figure(third_fewest[0]), third_at_limit[0], MIN_WORDS_AHEAD,
        third_grants[1], figure(third_fewest[1]), third_at_limit[1], MIN_WORDS_AHEAD);
    $display(
        "%s: last cells %0d urgent grants, fewest rank %s (%0d leaves a stripped frame a cycle)",
        name, last_grants, figure(last_fewest_rank), MIN_WORDS_AHEAD);
    $display(
        "%s: first cells of the next frame %0d grants while the frame ahead is sent, fewest rank %s (%0d leaves a stripped frame a cycle)",
        name, next_grants, figure(next_fewest_rank), MIN_WORDS_AHEAD);
  endfunction

  // collection and checks
  byte unsigned                       expect_bytes [NUM_CHANNELS] [$];
  int unsigned                        byte_pos     [NUM_CHANNELS];
  int unsigned                        current_id   [NUM_CHANNELS];
  longint unsigned                    last_sop     [NUM_CHANNELS];
  longint unsigned                    sop_offered  [NUM_CHANNELS];
  logic            [NUM_CHANNELS-1:0] sop_waiting;

  // eop to next sop on a stream whose queue holds a frame
  bit              [NUM_CHANNELS-1:0] next_waiting;
  bit              [NUM_CHANNELS-1:0] frame_held;
  bit              [NUM_CHANNELS-1:0] gap_armed;
  longint unsigned                    gap_eop      [NUM_CHANNELS];
  int unsigned                        gap_limit    [NUM_CHANNELS];
  int unsigned                        gap_count;
  int unsigned                        gap_late;
  int unsigned                        worst_gap;
  bit                                 check_gap;

  // the reader may take its next frame once a sop is offered, before the MAC takes it
  always @(posedge clk) begin
    for (int r = 0; r < NUM_CHANNELS; r++) begin
      if (!rst_n || (tx.valid[r] && tx.ready[r])) begin
        sop_waiting[r] <= 1'b0;
      end else if (tx.valid[r] && tx.sop[r] && !sop_waiting[r]) begin
        sop_waiting[r] <= 1'b1;
        sop_offered[r] <= cycle;
      end
    end
  end

  // the reader's order is judged where the VLAN editor offers the sop, ahead of the R-TAG stage
  longint unsigned edit_sop_q[NUM_CHANNELS][$];

  for (genvar gr = 0; gr < NUM_CHANNELS; gr++) begin : g_edit_sop
    bit              waiting;
    longint unsigned offered;
    always @(posedge clk) begin
      if (!rst_n) begin
        waiting <= 1'b0;
      end else if (dut.g_channel[gr].u_channel.edit_valid
          && dut.g_channel[gr].u_channel.edit_sop) begin
        if (dut.g_channel[gr].u_channel.edit_ready) begin
          waiting <= 1'b0;
          edit_sop_q[gr].push_back(waiting ? offered : cycle);
        end else if (!waiting) begin
          waiting <= 1'b1;
          offered <= cycle;
        end
      end
    end
  end

  task automatic take_sop(int r);
    int q = channel_dest(r);
    int unsigned id = tx.meta[r].ingress_ts.ns;
    edit_t expect_edit;
    frame_c f;
    int found_class = -1;
    if (!frames.exists(id)) begin
      fail($sformatf("channel %0d: sop of unknown frame %0d", r, id));
      return;
    end
    f = frames[id];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      foreach (model_queue[q][c][i]) begin
        if (model_queue[q][c][i] == id) found_class = c;
      end
    end
    if (found_class < 0 || !f.dest[q]) begin
      fail($sformatf("channel %0d: frame %0d not queued on port %0d", r, id, q));
      return;
    end
    if (!class_on_channel(r, found_class)) begin
      fail($sformatf("channel %0d: class %0d sent on the wrong MAC", r, found_class));
    end

    // per-queue order; discarded heads may be skipped during a link fault
    while (model_queue[q][found_class][0] != id) begin
      if (!allow_skips) begin
        fail($sformatf(
             "channel %0d: frame %0d overtook frame %0d in class %0d",
             r,
             id,
             model_queue[q][found_class][0],
             found_class
             ));
      end
      drops_seen[q]++;
      void'(model_queue[q][found_class].pop_front());
    end
    void'(model_queue[q][found_class].pop_front());

    // strict priority: a higher class waiting since before the previous sop must go first
    if (check_priority) begin
      for (int c = found_class + 1; c < NUM_CLASSES; c++) begin
        if (class_on_channel(
                r, c
            ) && model_queue[q][c].size() != 0 &&
                frames[model_queue[q][c][0]].enq_cycle < last_sop[r]) begin
          fail($sformatf("channel %0d: class %0d sent while class %0d waited", r, found_class, c));
        end
      end
    end

    sop_latency[r] = int'(cycle - f.enq_cycle);
    if (check_latency) begin
      int unsigned latency = int'(cycle - f.enq_cycle);
      if (latency > max_sop_latency) max_sop_latency = latency;
      if (latency > SOP_LATENCY_LIMIT) begin
        fail($sformatf("channel %0d: sop %0d cycles after enqueue", r, latency));
      end
    end

    edited_frame(f, q, expect_bytes[r]);
    if (tx.meta[r].length != LEN_W'(expect_bytes[r].size())) begin
      fail(
          $sformatf(
          "channel %0d: meta length %0d, expected %0d", r, tx.meta[r].length, expect_bytes[r].size()
          ));
    end
    // every tag and R-TAG edit lies ahead of the PTP message, which moves by the length change
    expect_edit = f.desc.edit;
    expect_edit.ptp_offset = f.desc.edit.ptp_offset + LEN_W'(expect_bytes[r].size() - f.length);
    if (tx.meta[r].src_port != f.desc.src_port || tx.meta[r].ingress_ts != f.desc.ts
        || tx.meta[r].edit != expect_edit) begin
      fail($sformatf("channel %0d: meta of frame %0d differs", r, id));
    end
    byte_pos[r]   = 0;
    current_id[r] = id;
    last_sop[r]   = edit_sop_q[r].size() != 0 ? edit_sop_q[r].pop_front() : cycle;
  endtask

  task automatic take_beat(int r);
    for (int k = 0; k < WORD_BYTES; k++) begin
      bit expect_valid = byte_pos[r] + k < expect_bytes[r].size();
      if (tx.keep[r][k] != expect_valid) begin
        fail($sformatf(
             "channel %0d: keep %b at byte %0d of %0d",
             r,
             tx.keep[r],
             byte_pos[r],
             expect_bytes[r].size()
             ));
        break;
      end
      if (expect_valid && tx.data[r][8*k+:8] != expect_bytes[r][byte_pos[r]+k]) begin
        fail($sformatf(
             "channel %0d: frame %0d byte %0d is %02x, expected %02x",
             r,
             current_id[r],
             byte_pos[r] + k,
             tx.data[r][8*k+:8],
             expect_bytes[r][byte_pos[r]+k]
             ));
        break;
      end
    end
    byte_pos[r] += WORD_BYTES;
    if (tx.eop[r] != (byte_pos[r] >= expect_bytes[r].size())) begin
      fail($sformatf(
           "channel %0d: eop %0b at byte %0d of %0d",
           r,
           tx.eop[r],
           byte_pos[r],
           expect_bytes[r].size()
           ));
    end
    if (tx.err[r]) begin
      fail($sformatf("channel %0d: beat with err", r));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_in_frame <= '0;
      mac_underrun <= '0;
      for (int q = 0; q < MAX_DEST; q++) line_gap[q] <= 0;
    end else begin
      for (int q = 0; q < MAX_DEST; q++) begin
        if (line_gap[q] != 0) line_gap[q] <= line_gap[q] - 1;
        line_stall[q] <= $urandom_range(99) < stall_percent[q];
      end
      for (int r = 0; r < channel_count; r++) begin
        if (tx.ready[r] && tx.valid[r]) begin
          if (tx.sop[r]) begin
            if (mac_in_frame[r]) fail($sformatf("channel %0d: sop inside a frame", r));
            take_sop(r);
            next_waiting[r] = frame_waiting(r, last_sop[r]);
            frame_held[r]   = 1'b0;
            mac_underrun[r] <= 1'b0;
          end else if (!mac_in_frame[r]) begin
            fail($sformatf("channel %0d: beat outside a frame", r));
          end
          take_beat(r);
          mac_in_frame[r] <= !tx.eop[r];
          if (tx.eop[r]) begin
            line_gap[channel_dest(r)] <= MIN_GAP + $urandom_range(extra_gap);
            copies_sent++;
            gap_armed[r] = check_gap && !allow_skips && next_waiting[r] && !frame_held[r];
            gap_eop[r]   = cycle;
            gap_limit[r] = EOP_TO_SOP_LIMIT;
            if (expect_bytes[r].size() < MIN_FRAME_BYTES) begin
              gap_limit[r] += (MIN_FRAME_BYTES - 1) / WORD_BYTES
                  - (expect_bytes[r].size() - 1) / WORD_BYTES;
            end
          end
        end else if (mac_in_frame[r] && !tx.ready[r]) begin
          frame_held[r] = 1'b1;
        end else if (tx.ready[r] && mac_in_frame[r] && !mac_underrun[r]) begin
          underruns++;
          mac_underrun[r] <= 1'b1;
          fail($sformatf(
               "channel %0d: underrun in frame %0d at byte %0d", r, current_id[r], byte_pos[r]));
        end
      end
    end
  end

  // A frame queued for channel r before the previous sop was offered must offer its sop
  // within EOP_TO_SOP_LIMIT cycles of the previous eop, or the MAC misses its earliest start.
  function automatic bit frame_waiting(int r, longint unsigned since);
    int q = channel_dest(r);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_on_channel(
              r, c
          ) && model_queue[q][c].size() != 0 &&
              frames[model_queue[q][c][0]].enq_cycle < since) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_armed = '0;
    end else begin
      for (int r = 0; r < channel_count; r++) begin
        if (gap_armed[r] && cycle > gap_eop[r] && tx.valid[r] && tx.sop[r]) begin
          automatic int gap = int'(cycle - gap_eop[r]);
          automatic edit_t next_edit = tx.meta[r].edit;
          automatic bit stripped = channel_dest(r) != HOST_PORT && !next_edit.no_edit
              && !next_edit.rtag_insert[channel_dest(r)] && next_edit.rtag_strip[channel_dest(r)];
          gap_armed[r] = 1'b0;
          if (stripped) stripped_measured++;
          gap_count++;
          // measured from the MAC's last slot, after any padding
          if (gap + EOP_TO_SOP_LIMIT - gap_limit[r] > worst_gap) begin
            worst_gap = gap + EOP_TO_SOP_LIMIT - gap_limit[r];
          end
          if (gap > gap_limit[r]) begin
            gap_late++;
            fail($sformatf(
                 "channel %0d: queued frame offers its sop %0d cycles after the eop (limit %0d), R-TAG stripped %0b",
                 r,
                 gap,
                 gap_limit[r],
                 stripped
                 ));
          end
        end
      end
    end
  end


  // credits and counter events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < channel_count; r++) begin
        if (credit.valid[r]) begin
          credit_events++;
          if (int'(credit.port[r]) != channel_dest(r)) begin
            fail($sformatf("channel %0d: credit for port %0d", r, credit.port[r]));
          end
          got_credit[credit.port[r]][credit.tclass[r]] += int'(credit.cells[r]);
        end
      end
      for (int q = 0; q < MAX_DEST; q++) begin
        if (cnt_ev[q].inc[CNT_DROP_LINK]) drop_events[q]++;
        if ((cnt_ev[q].inc & ~(PORT_CNT_NUM'(1) << CNT_DROP_LINK)) != '0
            || cnt_ev[q].rx_bytes != '0 || cnt_ev[q].tx_bytes != '0) begin
          fail($sformatf("port %0d: counter event outside DROP_LINK", q));
        end
      end
    end
  end

  // frames each port's MACs started, and the frames each reader has taken that have not started
  int unsigned port_starts   [MAX_DEST];
  int unsigned reader_holds  [NUM_CHANNELS];

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_holds
    assign reader_holds[r] = int'(dut.g_channel[r].u_channel.u_reader.frame_count)
        - int'(dut.g_channel[r].u_channel.u_reader.head_on_wire)
        - int'(dut.g_channel[r].u_channel.u_reader.spec);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < channel_count; r++) begin
        if (tx.valid[r] && tx.ready[r] && tx.sop[r]) port_starts[channel_dest(r)]++;
      end
    end
  end

  // worst wait of a request carrying a deadline (a reader sending its frame) at a bank
  int unsigned worst_urgent_wait;

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_wait
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      int unsigned waited;

      // the two upper key bits are 01 for an urgent request
      always @(posedge clk) begin
        if (!rst_n || !dut.g_channel[r].u_channel.u_reader.req_valid[b]
            || dut.g_channel[r].u_channel.u_reader.grant[b]) begin
          waited <= 0;
        end else if (dut.g_channel[r].u_channel.u_reader.req_key[b][KEY_W-1-:2] == 2'b01) begin
          waited <= waited + 1;
          if (waited + 1 > worst_urgent_wait) worst_urgent_wait = waited + 1;
        end
      end
    end
  end

  // worst wait of an express frame's first read on an idle port, which ranks first
  int unsigned worst_first_wait;

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_first_wait
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      int unsigned waited;

      always @(posedge clk) begin
        if (!rst_n || !dut.g_channel[r].u_channel.u_reader.req_valid[b]
            || dut.g_channel[r].u_channel.u_reader.grant[b]) begin
          waited <= 0;
        end else if (dut.g_channel[r].u_channel.u_reader.first_rank
            && int'(dut.g_channel[r].u_channel.u_reader.read_distance[b]) < NUM_BANKS) begin
          waited <= waited + 1;
          if (waited + 1 > worst_first_wait) worst_first_wait = waited + 1;
        end
      end
    end
  end

  // event trace for debugging (+trace)
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (enq.valid)
        $display(
            "%0d enq dest %b desc cells %0d fb %0d",
            cycle,
            enq.dest,
            enq.desc.frame.cells,
            enq.desc.frame.first_bank
        );
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_rd.req_valid[b])
          $display("%0d read bank %0d cell %0d", cycle, b, bank_rd.req_cell[b]);
        if (cell_free.valid[b])
          $display("%0d free bank %0d cell %0d", cycle, b, cell_free.cell_index[b]);
      end
      for (int r = 0; r < NUM_CHANNELS; r++) begin
        if (credit.valid[r]) $display("%0d credit %0d cells %0d", cycle, r, credit.cells[r]);
        if (tx.valid[r] && tx.ready[r])
          $display("%0d beat %0d sop %0b eop %0b", cycle, r, tx.sop[r], tx.eop[r]);
      end
    end
  end

  // scenario helpers

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit queues_empty();
    for (int q = 0; q < MAX_DEST; q++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (model_queue[q][c].size() != 0) return 1'b0;
      end
    end
    return mac_in_frame == '0;
  endfunction

  // waits until every queued copy has left (or been dropped), then checks the books
  // enable the held ports one after another, stagger cycles apart
  task automatic release_staggered(int stagger);
    for (int r = 0; r < NUM_CHANNELS; r++) last_sop[r] = cycle;
    for (int q = 0; q < MAX_DEST; q++) begin
      if (dest_exists(q)) begin
        cfg.port[q].tx_enable = 1'b1;
        wait_cycles(stagger);
      end
    end
  endtask

  task automatic drain(string name, bit expect_leftover);
    int waited = 0;
    int quiet = 0;
    // A frame whose cells have all been read and freed may still be on its stream, or not yet on
    // it in the cycle between an eop and the next sop, so the block counts as drained only once
    // nothing is left for DRAIN_QUIET cycles in a row.
    while (quiet < DRAIN_QUIET) begin
      @(negedge clk);
      waited++;
      if ((!expect_leftover && !queues_empty()) || cells_in_use != 0
          || (expect_leftover && (mac_in_frame != '0 || tx.valid != '0))) begin
        quiet = 0;
      end else begin
        quiet++;
      end
      if (waited > DRAIN_LIMIT) begin
        fail($sformatf("%s: not drained, %0d cells in use", name, cells_in_use));
        break;
      end
    end
    wait_cycles(20);
    if (cells_in_use != 0) fail($sformatf("%s: %0d cells never freed", name, cells_in_use));
    for (int q = 0; q < MAX_DEST; q++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (got_credit[q][c] != expect_credit[q][c]) begin
          fail($sformatf(
               "%s: port %0d class %0d credited %0d cells of %0d",
               name,
               q,
               c,
               got_credit[q][c],
               expect_credit[q][c]
               ));
        end
      end
    end
    if (tx.valid != '0) fail($sformatf("%s: stream still valid after drain", name));
    frames.delete();
  endtask

  task automatic configure(bit random_preempt);
    cfg = '0;
    for (int q = 0; q < MAX_DEST; q++) begin
      cfg.port[q].tx_enable = 1'b1;
      cfg.port[q].preemptable_classes = random_preempt ? 8'($urandom) : 8'h00;
      stall_percent[q] = 0;
    end
    extra_gap = 0;
  endtask

  function automatic port_mask_t random_dest(bit multicast);
    port_mask_t mask = '0;
    if (multicast) begin
      while ($countones(
          mask
      ) < 2) begin
        for (int q = 0; q < MAX_DEST; q++) begin
          if (dest_exists(q) && $urandom_range(1) == 1) mask[q] = 1'b1;
        end
      end
    end else begin
      int q = $urandom_range(NUM_PORTS);
      mask[(q==NUM_PORTS)?HOST_PORT : q] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int unsigned random_length();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(60, 72);
      1: return $urandom_range(60, 300);
      2: return $urandom_range(1400, 2044);
      default: return $urandom_range(60, 2044);
    endcase
  endfunction

  // every frame is built and enqueued by one driver process, so the simulator holds one
  // copy of that code however many scenarios ask for frames
  typedef struct {
    int unsigned length;
    int          first_bank;
    port_mask_t  dest;
    int          tclass_value;
    bit          ignore_avail;
  } request_t;

  request_t requests    [$];
  bit       driver_busy;

  task automatic new_and_enqueue(int unsigned length, int fb, port_mask_t dest, int tclass_value,
                                 bit ignore_avail = 1'b0);
    requests.push_back('{length, fb, dest, tclass_value, ignore_avail});
    do @(negedge clk); while (requests.size() != 0 || driver_busy);
  endtask

  initial begin
    request_t request;
    frame_c   f;
    driver_busy = 1'b0;
    forever begin
      @(negedge clk);
      if (requests.size() != 0) begin
        request = requests.pop_front();
        driver_busy = 1'b1;
        while (!cells_available(request.first_bank, cells_of(request.length))) @(negedge clk);
        f = make_frame(
            request.length,
            request.first_bank,
            request.dest,
            !request.ignore_avail && $urandom_range(
                9) == 0
        );
        for (int q = 0; q < MAX_DEST; q++) begin
          f.tclass[q] =
              tclass_t'((request.tclass_value < 0) ? $urandom_range(7) : request.tclass_value);
        end
        enqueue(f, request.ignore_avail);
        driver_busy = 1'b0;
      end
    end
  end

  // scenarios

  // one frame at a time on an idle block: sop within the latency bound
  task automatic scenario_latency();
    configure(1'b1);
    check_latency = 1'b1;
    for (int n = 0; n < 200; n++) begin
      new_and_enqueue(random_length(), $urandom_range(NUM_BANKS - 1), random_dest(
                      $urandom_range(3) == 0), -1);
      drain("latency", 1'b0);
    end
    check_latency = 1'b0;
    $display("latency: 200 frames, worst enqueue to sop %0d cycles (limit %0d)", max_sop_latency,
             SOP_LATENCY_LIMIT);
  endtask

  // random unicast and multicast traffic with stalls and gaps
  task automatic scenario_random();
    configure(1'b1);
    for (int q = 0; q < MAX_DEST; q++) stall_percent[q] = $urandom_range(3) * 10;
    extra_gap = 3;
    check_priority = 1'b1;
    for (int n = 0; n < RANDOM_FRAMES; n++) begin
      new_and_enqueue(random_length(), $urandom_range(NUM_BANKS - 1), random_dest(
                      $urandom_range(3) == 0), -1);
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(8));
    end
    drain("random", 1'b0);
    check_priority = 1'b0;
    $display("random: %0d frames, %0d copies sent, %0d bank reads", RANDOM_FRAMES, copies_sent,
             bank_reads);
  endtask

  // a long preemptable frame already sending while every express reader and a flood
  // start on the bank it needs next
  task automatic scenario_worst();
    int rounds = 0;
    configure(1'b0);
    cfg.port[0].preemptable_classes = 8'h01;
    for (int flood_kind = 0; flood_kind < 2; flood_kind++) begin
      for (int offset = 0; offset < 24; offset++) begin
        for (int fb = 0; fb < NUM_BANKS; fb++) begin
          port_mask_t flood = '0;
          for (int q = 1; q < NUM_PORTS; q++) flood[q] = 1'b1;
          flood[HOST_PORT] = 1'b1;

          new_and_enqueue(2044, fb, 9'b1, 0);
          while (!mac_in_frame[1]) @(negedge clk);
          wait_cycles(offset);
          if (flood_kind == 0) begin
            for (int q = 1; q < NUM_PORTS; q++) new_and_enqueue(2044, fb, 9'(1 << q), 7);
            new_and_enqueue(2044, fb, flood, 6);
          end else begin
            new_and_enqueue(2044, fb, flood, 7);
            for (int q = 1; q < NUM_PORTS; q++) new_and_enqueue(2044, fb, 9'(1 << q), 6);
          end
          new_and_enqueue(2044, fb, 9'b1, 0);
          drain("worst", 1'b0);
          rounds++;
        end
      end
    end
    $display("worst: %0d rounds, %0d underruns, worst wait of a sending reader %0d cycles", rounds,
             underruns, worst_urgent_wait);
  endtask

  // Every port but the last, and the host from the second pass on, sends 2,044-byte frames with
  // one first bank. Their MACs start one cycle apart in the first two passes, so their reads meet
  // one bank in consecutive cycles, and all in one cycle in the third. A 60-byte express frame for
  // the idle last port is enqueued at every offset from the first start over three rounds of the
  // banks, with every first bank, and its sop must meet the idle port's bound.
  task automatic scenario_busy_banks();
    int idle_port = NUM_PORTS - 1;
    int rounds = 0;
    int unsigned worst_latency = 0;
    configure(1'b0);
    for (int pass = 0; pass < 3; pass++) begin
      for (int offset = 0; offset < 12 * NUM_BANKS; offset++) begin
        for (int fb = 0; fb < NUM_BANKS; fb++) begin
          frame_c f;
          for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b0;
          cfg.port[idle_port].tx_enable = 1'b1;
          for (int q = 0; q < idle_port; q++) new_and_enqueue(2044, 0, port_mask_t'(1) << q, 7);
          if (pass != 0) new_and_enqueue(2044, 0, port_mask_t'(1) << HOST_PORT, 7);
          wait_cycles(IDLE_WAIT);
          fork
            begin
              for (int q = 0; q < idle_port; q++) begin
                cfg.port[q].tx_enable = 1'b1;
                if (pass != 2) wait_cycles(1);
              end
              if (pass != 0) cfg.port[HOST_PORT].tx_enable = 1'b1;
            end
            begin
              wait_cycles(offset);
              new_and_enqueue(60, fb, port_mask_t'(1) << idle_port, 7);
            end
          join
          while (mac_in_frame[2*idle_port] == 1'b0) @(negedge clk);
          if (sop_latency[2*idle_port] > worst_latency) worst_latency = sop_latency[2*idle_port];
          if (sop_latency[2*idle_port] > SOP_LATENCY_LIMIT) begin
            fail($sformatf("busy banks: offset %0d first bank %0d, sop %0d cycles after enqueue",
                           offset, fb, sop_latency[2*idle_port]));
          end
          drain("busy banks", 1'b0);
          rounds++;
        end
      end
    end
    $display(
        "busy banks: %0d rounds, worst enqueue to sop %0d cycles (limit %0d), worst first read wait %0d cycles, worst wait of a sending reader %0d cycles, %0d underruns",
        rounds, worst_latency, SOP_LATENCY_LIMIT, worst_first_wait, worst_urgent_wait, underruns);
    if (worst_first_wait > FIRST_WAIT_LIMIT) begin
      fail($sformatf("busy banks: a first read waited %0d cycles (limit %0d)", worst_first_wait,
                     FIRST_WAIT_LIMIT));
    end
  endtask

  // full load on every reader at once: each port's express and preemptable MAC and the host
  task automatic scenario_full_load();
    configure(1'b0);
    clear_defer_figures();
    for (int q = 0; q < NUM_PORTS; q++) cfg.port[q].preemptable_classes = 8'h0F;
    for (int n = 0; n < RANDOM_FRAMES / 2; n++) begin
      new_and_enqueue($urandom_range(1) == 1 ? 2044 : $urandom_range(60, 200), $urandom_range(
                      NUM_BANKS - 1), random_dest($urandom_range(7) == 0), -1);
    end
    drain("full load", 1'b0);
    $display("full load: %0d frames, %0d underruns, worst wait of a sending reader %0d cycles",
             RANDOM_FRAMES / 2, underruns, worst_urgent_wait);
    report_defer_figures("full load");
  endtask

  // every destination holds a queue of back-to-back frames, first of every length up to 260
  // bytes and a spread of longer ones, then short frames alternating with random lengths; the
  // queues fill with TX_ENABLE clear and all lines start together
  task automatic scenario_line_rate();
    int unsigned lengths[$];
    int unsigned gaps_before = gap_count;
    configure(1'b0);
    clear_defer_figures();
    clear_read_figures();
    for (int length = 60; length <= 260; length++) lengths.push_back(length);
    for (int length = 261; length <= 2044; length += 23) lengths.push_back(length);
    for (int round = 0; round < 2; round++) begin
      for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b0;
      for (int n = 0; n < lengths.size(); n++) begin
        for (int q = 0; q < MAX_DEST; q++) begin
          if (dest_exists(q)) begin
            int unsigned length = (round == 0) ? lengths[(n + 31 * q) % lengths.size()]
                : (n % 2 == 0) ? 60 : random_length();
            new_and_enqueue(length, $urandom_range(NUM_BANKS - 1), port_mask_t'(1) << q, -1);
          end
        end
      end
      for (int r = 0; r < NUM_CHANNELS; r++) last_sop[r] = cycle;
      for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b1;
      drain("line rate", 1'b0);
    end
    $display(
        "line rate: %0d frames, %0d queued frames after an eop, worst eop to sop %0d cycles (limit %0d), %0d late",
        2 * lengths.size() * (NUM_PORTS + 1), gap_count - gaps_before, worst_gap, EOP_TO_SOP_LIMIT,
        gap_late);
    report_read_figures("line rate");
    report_defer_figures("line rate");
  endtask

  // Every frame has its R-TAG stripped, with random VLAN edits, queued on every port and then
  // sent back to back: 64, 65, 127 and 1,500 bytes with FCS, then a random mix. Every queued frame
  // must offer its sop in time for the MAC's earliest start, as in every other scenario.
  task automatic scenario_strip_rate();
    int unsigned sizes[5] = '{64, 65, 127, 1500, 0};
    int unsigned gaps_before = gap_count;
    int unsigned late_before = gap_late;
    int unsigned underruns_before = underruns;
    configure(1'b0);
    clear_read_figures();
    strip_all = 1'b1;
    for (int size = 0; size < 5; size++) begin
      for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b0;
      for (int n = 0; n < STRIP_FRAMES; n++) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          int unsigned length = sizes[size] != 0 ? sizes[size] - FCS_BYTES : random_length();
          new_and_enqueue(length, $urandom_range(NUM_BANKS - 1), port_mask_t'(1) << q, -1);
        end
      end
      for (int r = 0; r < NUM_CHANNELS; r++) last_sop[r] = cycle;
      for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b1;
      drain("strip rate", 1'b0);
    end
    strip_all = 1'b0;
    $display(
        "strip rate: %0d frames stripped, %0d queued frames after an eop, %0d late, %0d underruns",
        5 * STRIP_FRAMES * NUM_PORTS, gap_count - gaps_before, gap_late - late_before,
        underruns - underruns_before);
    report_read_figures("strip rate");
  endtask

  // An S-tag, a C-tag and an R-TAG received and a C-tag pushed on every port: the R-TAG behind
  // three tags is stripped, then rewritten, and inserted behind them when the frame has none.
  task automatic scenario_tag_stack();
    configure(1'b0);
    stack_test = 1'b1;
    for (int action = 0; action < 3; action++) begin
      stack_rtag_in = action != 2;
      stack_insert  = action != 0;
      for (int n = 0; n < 100; n++) begin
        new_and_enqueue(random_length(), $urandom_range(NUM_BANKS - 1), random_dest(
                        $urandom_range(1) == 0), -1);
      end
      drain("tag stack", 1'b0);
    end
    stack_test = 1'b0;
    $display("tag stack: 300 frames with a pushed tag, an S-tag and a C-tag ahead of the R-TAG");
  endtask

  // frames reaching the head during a link fault are dropped and counted
  task automatic scenario_link_fault();
    int unsigned sent_before;
    int unsigned expect_drops[MAX_DEST];
    configure(1'b1);
    clear_defer_figures();
    allow_skips = 1'b1;
    for (int q = 0; q < MAX_DEST; q++) begin
      drop_events[q]  = 0;
      drops_seen[q]   = 0;
      expect_drops[q] = 0;
    end

    // whole fault: every copy to a faulty port is dropped
    link_fault = '0;
    link_fault[1] = 1'b1;
    link_fault[2] = 1'b1;
    sent_before = copies_sent;
    for (int n = 0; n < 300; n++) begin
      port_mask_t dest = random_dest($urandom_range(2) == 0);
      for (int q = 0; q < MAX_DEST; q++) begin
        if (dest[q] && link_fault[q]) expect_drops[q]++;
      end
      new_and_enqueue(random_length(), $urandom_range(NUM_BANKS - 1), dest, -1);
    end
    drain("link fault", 1'b1);
    for (int q = 0; q < MAX_DEST; q++) begin
      if (link_fault[q]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          drops_seen[q] += model_queue[q][c].size();
          model_queue[q][c].delete();
        end
      end
      if (drop_events[q] != expect_drops[q] || drops_seen[q] != expect_drops[q]) begin
        fail($sformatf(
             "link fault: port %0d counted %0d drops, model %0d, expected %0d",
             q,
             drop_events[q],
             drops_seen[q],
             expect_drops[q]
             ));
      end
    end

    // fault raised and cleared under traffic: every copy is sent or counted once
    for (int q = 0; q < MAX_DEST; q++) begin
      drop_events[q] = 0;
      drops_seen[q]  = 0;
    end
    link_fault = '0;
    for (int n = 0; n < 600; n++) begin
      if (n % 150 == 40) link_fault[3] = 1'b1;
      if (n % 150 == 100) link_fault[3] = 1'b0;
      new_and_enqueue(random_length(), $urandom_range(NUM_BANKS - 1), random_dest(
                      $urandom_range(2) == 0), -1);
    end
    link_fault = '0;
    drain("link fault toggled", 1'b1);
    for (int q = 0; q < MAX_DEST; q++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        drops_seen[q] += model_queue[q][c].size();
        model_queue[q][c].delete();
      end
      if (drop_events[q] != drops_seen[q]) begin
        fail($sformatf(
             "link fault toggled: port %0d counted %0d drops, model %0d",
             q,
             drop_events[q],
             drops_seen[q]
             ));
      end
    end
    allow_skips = 1'b0;
    $display("link fault: drops counted %0d on port 1, %0d on port 2, %0d on port 3",
             expect_drops[1], expect_drops[2], drop_events[3]);
    report_defer_figures("link fault");
  endtask

  // A link fault begins while every faulty port sends its first frame and the rest wait, some of
  // them taken by a reader. A reader may keep the frame it had taken, but every other frame reaches
  // the head during the fault and is discarded and counted, so at most one frame a reader starts
  // after the fault. Port 1 has its MAC merge sublayer off, port 2 a preemptable class for each
  // express one, and the host one reader. The faults of the rounds of random lengths last long
  // enough for the discard walk of every frame.
  task automatic scenario_fault_behind();
    port_mask_t  faulty;
    int unsigned starts_before[MAX_DEST];
    int unsigned starts_at_fault[MAX_DEST];
    int unsigned late_starts[MAX_DEST];
    int unsigned held_at_fault;
    int unsigned waited;
    configure(1'b0);
    clear_defer_figures();
    allow_skips = 1'b1;
    faulty = '0;
    faulty[1] = 1'b1;
    faulty[2] = 1'b1;
    faulty[HOST_PORT] = 1'b1;
    cfg.port[2].preemptable_classes = 8'hF0;

    for (int round = 0; round < 4; round++) begin
      for (int q = 0; q < MAX_DEST; q++) begin
        drop_events[q] = 0;
        drops_seen[q] = 0;
        if (faulty[q]) cfg.port[q].tx_enable = 1'b0;
      end
      for (int n = 0; n < 20; n++) begin
        new_and_enqueue(round < 2 ? 128 : random_length(), $urandom_range(NUM_BANKS - 1), faulty,
                        -1);
      end
      for (int q = 0; q < MAX_DEST; q++) starts_before[q] = port_starts[q];
      for (int q = 0; q < MAX_DEST; q++) begin
        if (faulty[q]) cfg.port[q].tx_enable = 1'b1;
      end

      // the fault begins a few beats into every faulty port's first frame
      waited = 0;
      while (waited < DRAIN_LIMIT) begin
        bit all_started = 1'b1;
        for (int q = 0; q < MAX_DEST; q++) begin
          if (faulty[q] && port_starts[q] == starts_before[q]) all_started = 1'b0;
        end
        if (all_started) break;
        @(negedge clk);
        waited++;
      end
      if (waited >= DRAIN_LIMIT) fail("fault behind: a faulty port started no frame");
      wait_cycles(4 + round % 2);
      link_fault = faulty;
      for (int q = 0; q < MAX_DEST; q++) starts_at_fault[q] = port_starts[q];
      held_at_fault = 0;
      for (int r = 0; r < NUM_CHANNELS; r++) begin
        if (faulty[channel_dest(r)]) held_at_fault += reader_holds[r];
      end
      wait_cycles(round < 2 ? 600 : 3000);
      link_fault = '0;
      drain("fault behind", 1'b1);

      for (int q = 0; q < MAX_DEST; q++) begin
        int unsigned readers = (q == HOST_PORT) ? 1 : 2;
        if (!faulty[q]) continue;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          drops_seen[q] += model_queue[q][c].size();
          model_queue[q][c].delete();
        end
        late_starts[q] = port_starts[q] - starts_at_fault[q];
        if (drop_events[q] != drops_seen[q]
            || drop_events[q] + port_starts[q] - starts_before[q] != 20) begin
          fail($sformatf(
               "fault behind: port %0d counted %0d drops, model %0d, %0d of 20 frames sent",
               q,
               drop_events[q],
               drops_seen[q],
               port_starts[q] - starts_before[q]
               ));
        end
        if (late_starts[q] > readers) begin
          fail($sformatf(
               "fault behind: port %0d started %0d frames after the fault began, %0d counted",
               q,
               late_starts[q],
               drop_events[q]
               ));
        end
      end
      $display(
          "fault behind: round %0d, %0d unstarted frames held at the fault, drops %0d, %0d, %0d and starts after it %0d, %0d, %0d on ports 1, 2 and host",
          round, held_at_fault, drop_events[1], drop_events[2], drop_events[HOST_PORT],
          late_starts[1], late_starts[2], late_starts[HOST_PORT]);
    end
    allow_skips = 1'b0;
    report_defer_figures("fault behind");
  endtask

  // Transmit disabled: a copy is offered in every cycle and admitted as the buffer admits it,
  // by desc_avail at the end of the cycle, with its enqueue in the next cycle. Exactly DESC_COUNT
  // copies must be taken and the rest refused.
  localparam int FILL_EXTRA = 8;

  bit fill_on;
  int fill_port;
  bit fill_admit;

  always @(posedge clk) fill_admit <= fill_on && desc_avail[fill_port];

  task automatic scenario_fill(int q);
    port_mask_t dest = port_mask_t'(1) << q;
    int admitted = 0;
    frame_c f;
    configure(1'b0);
    cfg.port[q].tx_enable = 1'b0;
    check_priority = 1'b1;
    while (requests.size() != 0 || driver_busy) @(negedge clk);
    fill_port = q;
    fill_on = 1'b1;
    for (int n = 1; n <= DESC_COUNT + FILL_EXTRA; n++) begin
      @(negedge clk);
      if (n == DESC_COUNT + FILL_EXTRA) fill_on = 1'b0;
      if (fill_admit) begin
        f = make_frame(60, $urandom_range(NUM_BANKS - 1), dest, 1'b0);
        for (int k = 0; k < MAX_DEST; k++) f.tclass[k] = tclass_t'($urandom_range(7));
        drive_enqueue(f);
        admitted++;
      end else begin
        enq.valid = 1'b0;
        enq.dest  = '0;
      end
    end
    @(negedge clk);
    enq.valid = 1'b0;
    enq.dest  = '0;
    @(negedge clk);
    if (admitted != DESC_COUNT) begin
      fail($sformatf("fill: %0d of %0d copies admitted with %0d descriptors", admitted,
                     DESC_COUNT + FILL_EXTRA, DESC_COUNT));
    end
    if (desc_avail[q]) fail("fill: desc_avail high with every descriptor held");
    wait_cycles(50);
    if (copies_sent + DESC_COUNT != copies_enqueued) fail("fill: a frame left while disabled");
    for (int r = 0; r < NUM_CHANNELS; r++) last_sop[r] = cycle;
    cfg.port[q].tx_enable = 1'b1;
    drain("fill", 1'b0);
    if (!desc_avail[q]) fail("fill: desc_avail low after the queue drained");
    check_priority = 1'b0;
    $display("fill: port %0d held %0d descriptors", q, DESC_COUNT);
  endtask

  // every express reader and the host hold long frames on one first bank and their MACs
  // start in the same cycle, so every later request of theirs meets the others' on one bank
  task automatic scenario_aligned();
    configure(1'b0);
    for (int round = 0; round < 4 * NUM_BANKS; round++) begin
      for (int q = 0; q < MAX_DEST; q++) stall_percent[q] = 100;
      wait_cycles(4);
      for (int q = 0; q < MAX_DEST; q++) begin
        if (dest_exists(q)) begin
          new_and_enqueue(2044, round % NUM_BANKS, port_mask_t'(1) << q, 7);
          if (round >= NUM_BANKS) new_and_enqueue(2044, round % NUM_BANKS, port_mask_t'(1) << q, 7);
        end
      end
      wait_cycles(30 + round);
      for (int q = 0; q < MAX_DEST; q++) stall_percent[q] = 0;
      drain("aligned", 1'b0);
    end
    $display("aligned: %0d rounds, %0d underruns, worst wait of a sending reader %0d cycles",
             4 * NUM_BANKS, underruns, worst_urgent_wait);
  endtask

  // The worst and aligned cases again with every frame's tag popped, so the editor needs each
  // cell a beat sooner than its words ahead, and the third cell of a four-port frame is granted
  // at the end of its wait.
  task automatic scenario_pop();
    clear_read_figures();
    force_pop = 1'b1;
    scenario_worst();
    scenario_aligned();
    force_pop = 1'b0;
    report_read_figures("pop");
    $display("pop: worst and aligned with every tag popped, %0d underruns, worst wait of a sending reader %0d cycles",
             underruns, worst_urgent_wait);
  endtask

  // Three-cell frames back to back on every line, the n-th frame of every line with its first
  // cell in bank n, so that the third cells, urgent from the sop in the four-port build, meet at
  // one bank and every line's next frame waits for the grant of such a last cell. The lines start
  // together and then one to seven cycles apart, for every length of the last cell, without and
  // with a popped tag, every frame keeping its R-TAG or with random R-TAG edits.
  task automatic scenario_third_cells(bit mixed);
    string name = mixed ? "third cells mixed" : "third cells";
    configure(1'b0);
    clear_read_figures();
    rtag_kept = !mixed;
    for (int popped = 0; popped < 2; popped++) begin
      force_pop = popped[0];
      for (int words = 1; words <= CELL_BYTES / WORD_BYTES; words++) begin
        for (int stagger = 0; stagger < 8; stagger++) begin
          for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b0;
          for (int n = 0; n < THIRD_FRAMES; n++) begin
            for (int q = 0; q < MAX_DEST; q++) begin
              if (dest_exists(q)) begin
                new_and_enqueue(2 * CELL_BYTES + WORD_BYTES * words - 4, n % NUM_BANKS,
                                port_mask_t'(1) << q, 7);
              end
            end
          end
          release_staggered(stagger);
          drain(name, 1'b0);
        end
      end
    end
    force_pop = 1'b0;
    rtag_kept = 1'b0;
    report_read_figures(name);
  endtask

  // Every line sends frames whose first cell lies in the bank of the last cell of the frame
  // before, and whose last cell holds one word, so that at every frame boundary a line asks the
  // bank it has just been served by again with the next frame's first cell. The lines start
  // together and then one to three cycles apart.
  task automatic scenario_boundary();
    int bank[MAX_DEST];
    configure(1'b0);
    clear_read_figures();
    for (int stagger = 0; stagger < 4; stagger++) begin
      for (int q = 0; q < MAX_DEST; q++) begin
        cfg.port[q].tx_enable = 1'b0;
        bank[q] = q % NUM_BANKS;
      end
      for (int n = 0; n < BOUNDARY_FRAMES; n++) begin
        for (int q = 0; q < MAX_DEST; q++) begin
          if (dest_exists(q)) begin
            int cells = $urandom_range(3, 9);
            new_and_enqueue(CELL_BYTES * (cells - 1) + $urandom_range(1, WORD_BYTES), bank[q],
                            port_mask_t'(1) << q, 7);
            bank[q] = (bank[q] + cells - 1) % NUM_BANKS;
          end
        end
      end
      release_staggered(stagger);
      drain("boundary", 1'b0);
    end
    report_read_figures("boundary");
  endtask

  // Frames with a popped tag and a short last cell back to back on every line but the last, while
  // the idle last port is sent a fresh frame whenever its line has been idle long enough, so that
  // its first-rank reads pass the first reads of the frames that follow a popped one.
  task automatic scenario_pop_gap();
    int idle_port = NUM_PORTS - 1;
    configure(1'b0);
    clear_read_figures();
    force_pop = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b0;
      cfg.port[idle_port].tx_enable = 1'b1;
      for (int n = 0; n < POP_GAP_FRAMES; n++) begin
        for (int q = 0; q < MAX_DEST; q++) begin
          if (dest_exists(q) && q != idle_port) begin
            new_and_enqueue(CELL_BYTES * $urandom_range(2, 8) + $urandom_range(1, WORD_BYTES),
                            $urandom_range(NUM_BANKS - 1), port_mask_t'(1) << q, 7);
          end
        end
      end
      for (int r = 0; r < NUM_CHANNELS; r++) last_sop[r] = cycle;
      for (int q = 0; q < MAX_DEST; q++) cfg.port[q].tx_enable = 1'b1;
      for (int n = 0; n < POP_GAP_FRESH; n++) begin
        wait_cycles(IDLE_WAIT + $urandom_range(round * 8));
        new_and_enqueue(MIN_FRAME_BYTES + $urandom_range(round * 40), $urandom_range(NUM_BANKS - 1),
                        port_mask_t'(1) << idle_port, 7);
      end
      drain("pop gap", 1'b0);
    end
    force_pop = 1'b0;
    report_read_figures("pop gap");
  endtask

  // reset in the middle of traffic: the clear runs again and traffic passes afterwards
  task automatic scenario_reset();
    int unsigned init_cycles = 0;
    configure(1'b1);
    for (int n = 0; n < 200; n++) begin
      new_and_enqueue(random_length(), $urandom_range(NUM_BANKS - 1), random_dest(
                      $urandom_range(3) == 0), -1);
    end
    rst_n = 1'b0;
    wait_cycles(3);
    for (int q = 0; q < MAX_DEST; q++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        model_queue[q][c].delete();
        expect_credit[q][c] = 0;
        got_credit[q][c] = 0;
      end
    end
    frames.delete();
    reset_memory();
    rst_n = 1'b1;
    while (!clear_done) begin
      @(negedge clk);
      init_cycles++;
      if (init_cycles > INIT_CYCLES) begin
        fail("reset: clear_done late after a reset under traffic");
        break;
      end
    end
    for (int n = 0; n < 300; n++) begin
      new_and_enqueue(random_length(), $urandom_range(NUM_BANKS - 1), random_dest(
                      $urandom_range(3) == 0), -1);
    end
    drain("reset", 1'b0);
    $display("reset: clear_done %0d cycles after a reset under traffic", init_cycles);
  endtask


  // scenarios named by +scenario, where all stands for every scenario but strip and third
  string scenario_names[$];

  function automatic bit runs(string name);
    foreach (scenario_names[i]) begin
      if (scenario_names[i] == name) return 1'b1;
      if (scenario_names[i] == "all" && name != "strip" && name != "third") return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit known_scenario(string name);
    string known[] = '{"all", "latency", "fill", "worst", "busy", "random", "full", "line", "strip",
                       "stack", "link", "fault", "aligned", "pop", "third", "boundary", "popgap",
                       "reset"};
    foreach (known[i]) begin
      if (known[i] == name) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void split_names(string text, ref string names[$]);
    int start = 0;
    names.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        names.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  initial begin
    int unsigned init_cycles;
    string scenario;
    rst_n = 1'b0;
    link_fault = '0;
    force_pop = 1'b0;
    enq.valid = 1'b0;
    enq.dest = '0;
    enq.tclass = '0;
    enq.desc = '0;
    time_now.now = '0;
    time_now.step_ns = 9'd3;
    time_now.step_ns_next = 9'd3;
    time_now.jump = 1'b0;
    configure(1'b0);
    reset_memory();
    for (int q = 0; q < MAX_DEST; q++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        expect_credit[q][c] = 0;
        got_credit[q][c] = 0;
      end
      drop_events[q] = 0;
    end
    // +scenario=strip and +scenario=third run scenarios that the full run leaves out for run time,
    // and a list such as +scenario=fill,random runs those alone
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "all";
    end
    split_names(scenario, scenario_names);
    foreach (scenario_names[i]) begin
      if (!known_scenario(scenario_names[i])) $fatal(1, "unknown scenario %s", scenario_names[i]);
    end
    trace = $test$plusargs("trace");
    check_gap = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    init_cycles = 0;
    while (!clear_done) begin
      @(negedge clk);
      init_cycles++;
      if (init_cycles > INIT_CYCLES) begin
        $fatal(1, "clear_done not set %0d cycles after reset", INIT_CYCLES);
      end
    end
    $display("init: clear_done after %0d cycles (limit %0d)", init_cycles, INIT_CYCLES);
    clear_read_figures();

    if (runs("latency")) scenario_latency();
    if (runs("fill")) begin
      scenario_fill(2);
      scenario_fill(HOST_PORT);
    end
    if (runs("worst")) scenario_worst();
    if (runs("busy")) scenario_busy_banks();
    if (runs("random")) scenario_random();
    if (runs("full")) scenario_full_load();
    if (runs("line")) scenario_line_rate();
    if (runs("strip")) scenario_strip_rate();
    if (runs("stack")) scenario_tag_stack();
    if (runs("link")) scenario_link_fault();
    if (runs("fault")) scenario_fault_behind();
    if (runs("aligned")) scenario_aligned();
    if (runs("pop")) scenario_pop();
    if (runs("third")) begin
      scenario_third_cells(1'b1);
      scenario_third_cells(1'b0);
    end
    if (runs("boundary")) scenario_boundary();
    if (runs("popgap")) scenario_pop_gap();
    if (runs("reset")) scenario_reset();
    report_defer_figures("last scenario");

    $display(
        "eop to sop: %0d queued frames after an eop, worst %0d cycles (limit %0d), %0d of them stripped, %0d late",
        gap_count, worst_gap, EOP_TO_SOP_LIMIT, stripped_measured, gap_late);
    if (errors != 0) $fatal(1, "tb_nt_egress: %0d errors", errors);
    $display(
        "tb_nt_egress: %0d ports, %0d copies enqueued, %0d sent, %0d credits, %0d cells freed, PASS",
        NUM_PORTS, copies_enqueued, copies_sent, credit_events, cells_freed);
    $finish;
  end

  // fill of the FIFOs of cells read before their frame started, printed at the finish, and per
  // scenario the fill, the longest wait of a FIFO head for its count and the cycles in which a
  // sop beat met its start threshold but waited for room in its FIFO
  int unsigned defer_fill;
  int unsigned defer_scenario_fill;
  int unsigned head_wait_worst;
  int unsigned room_wait_cycles;

  for (genvar r = 0; r < NUM_CHANNELS; r++) begin : g_defer_fill
    int unsigned head_wait;

    always @(posedge clk) begin
      if (rst_n && 32'(dut.g_channel[r].u_channel.u_defer.count) > defer_fill) begin
        defer_fill = 32'(dut.g_channel[r].u_channel.u_defer.count);
      end
      if (rst_n && 32'(dut.g_channel[r].u_channel.u_defer.count) > defer_scenario_fill) begin
        defer_scenario_fill = 32'(dut.g_channel[r].u_channel.u_defer.count);
      end
      if (!rst_n || !dut.g_channel[r].u_channel.u_defer.head_valid || dut.g_channel[r].u_channel.u_defer.take) begin
        head_wait <= 0;
      end else begin
        head_wait <= head_wait + 1;
        if (head_wait + 1 > head_wait_worst) head_wait_worst = head_wait + 1;
      end
      if (rst_n && !dut.g_channel[r].u_channel.u_reader.defer_room && dut.g_channel[r].u_channel.u_reader.frame_valid
          && !dut.g_channel[r].u_channel.in_frame
          && dut.g_channel[r].u_channel.u_reader.oldest == dut.g_channel[r].u_channel.u_reader.head_base
          && (dut.g_channel[r].u_channel.u_reader.start_needed & ~dut.g_channel[r].u_channel.u_reader.slot_valid
          & (dut.g_channel[r].u_channel.u_reader.start_first | ~dut.g_channel[r].u_channel.u_reader.slot_in_flight))
          == '0) begin
        room_wait_cycles++;
      end
    end
  end

  function automatic void clear_defer_figures();
    defer_scenario_fill = 0;
    head_wait_worst = 0;
    room_wait_cycles = 0;
  endfunction

  function automatic void report_defer_figures(string name);
    $display(
        "%s: deferred counts, FIFO fill at most %0d of 16, longest wait of a FIFO head %0d cycles, %0d cycles of a sop beat held for FIFO room",
        name, defer_scenario_fill, head_wait_worst, room_wait_cycles);
    clear_defer_figures();
  endfunction

  final $display("deferred count FIFO fill at most %0d of 16", defer_fill);

endmodule
