module nt_egress_queue_formal
  import nt_pkg::*;
  import nt_sched_pkg::*;
#(
    localparam int COUNT_W = DESC_W + 1,
    localparam int READERS = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enq_valid,
    input tclass_t               enq_class,
    input logic                  pop_valid,
    input tclass_t               pop_class,
    input logic                  pop_commit,
    input logic                  pop_discard,
    input logic                  mark,
    input logic    [READERS-1:0] start_request,
    input logic                  return_request,
    input logic                  return_reader,
    input logic                  pop_reader
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // the frames each reader holds that have not started, oldest first
  logic    [    READERS-1:0][       1:0]             list_count;
  logic    [    READERS-1:0][       1:0][DESC_W-1:0] list_index;
  tclass_t [    READERS-1:0][       1:0]             list_class;

  // one frame, chosen freely among the enqueues, carries a mark in its length
  logic                                              marked_q;
  desc_t                                             enq_desc;
  desc_t                                             pop_desc;
  logic    [     DESC_W-1:0]                         pop_desc_index;
  logic                                              desc_avail;
  logic    [NUM_CLASSES-1:0]                         class_ready;
  logic    [NUM_CLASSES-1:0]                         class_queued;
  logic    [      DUR_W-1:0]                         head_duration  [NUM_CLASSES];
  logic                                              mark_now;
  logic    [    READERS-1:0]                         start_valid;
  logic    [    READERS-1:0][DESC_W-1:0]             start_index;
  logic                                              return_valid;
  logic    [            1:0]                         return_frames;
  tclass_t [            1:0]                         return_class;
  logic    [            1:0][DESC_W-1:0]             return_index;
  logic                                              return_apply;

  assign mark_now = mark && enq_valid && !marked_q;

  always_comb begin
    enq_desc = '0;
    enq_desc.length[0] = mark_now;
  end

  // a reader hands back every frame it holds, and starts its oldest, never both at once
  assign return_valid  = return_request && list_count[return_reader] != '0;
  assign return_frames = {list_count[return_reader] == 2'd2, 1'b1};
  assign return_class  = list_class[return_reader];
  assign return_index  = list_index[return_reader];

  for (genvar r = 0; r < READERS; r++) begin : g_start
    assign start_valid[r] = start_request[r] && list_count[r] != '0
        && !(return_valid && return_reader == 1'(r));
    assign start_index[r] = list_index[r][0];
  end

  nt_egress_queue u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enq_valid     (enq_valid),
      .enq_class     (enq_class),
      .enq_desc      (enq_desc),
      .desc_avail    (desc_avail),
      .class_ready   (class_ready),
      .class_queued  (class_queued),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .pop_commit    (pop_commit),
      .pop_discard   (pop_discard),
      .pop_desc      (pop_desc),
      .pop_desc_index(pop_desc_index),
      .head_duration (head_duration),
      .start_valid   (start_valid),
      .start_index   (start_index),
      .return_valid  (return_valid),
      .return_frames (return_frames),
      .return_class  (return_class),
      .return_index  (return_index),
      .return_length ('0),
      .return_apply  (return_apply)
  );

  logic unused_duration;

  assign unused_duration = ^{head_duration[0], desc_avail};

  // Pops, enqueues, starts and returns follow the scheduler, the buffer and the readers: a read
  // only of a ready class and never while a return waits, an enqueue only with an index to
  // give, a reader holding at most two frames, a discard only to a reader that holds none, a
  // class taken by one reader only while the other holds none of its frames, and a start only
  // once the descriptor of the reader's last start is on its way out.
  tclass_t pending_class_q;
  logic    pending_reader_q;
  logic    taken;
  logic    taken_kept;
  logic    taken_reader;

  assign taken = u_queue.pending && pop_commit;
  assign taken_kept = taken && !pop_discard;
  assign taken_reader = pending_reader_q;

  always_comb begin
    if (rst_n) begin
      assume (!pop_valid || class_ready[pop_class]);
      assume (!pop_valid || !return_valid);
      assume (!enq_valid || u_queue.alloc_ok);
      assume (!taken_kept || list_count[taken_reader] != 2'd2);
      assume (!(taken && pop_discard) || list_count[taken_reader] == '0);
      for (int k = 0; k < 2; k++) begin
        assume (!taken || !(2'(k) < list_count[!taken_reader]
            && list_class[!taken_reader][k] == pending_class_q));
      end
      for (int r = 0; r < READERS; r++) begin
        assume (!start_request[r] || !u_queue.start_held[r] || u_queue.start_release[r]);
      end
    end
  end

  // frames of each class, counted from the ports
  logic [    COUNT_W-1:0]              queued_q [NUM_CLASSES];
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] returned;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] enqueued;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] left;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      returned[c] = COUNT_W'(return_apply && return_class[0] == tclass_t'(c))
          + COUNT_W'(return_apply && return_frames[1] && return_class[1] == tclass_t'(c));
      enqueued[c] = COUNT_W'(enq_valid && enq_class == tclass_t'(c));
      left[c] = COUNT_W'(taken && pending_class_q == tclass_t'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queued_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queued_q[c] <= queued_q[c] + enqueued[c] + returned[c] - left[c];
      end
    end
    if (pop_valid) begin
      pending_class_q  <= pop_class;
      pending_reader_q <= pop_reader;
    end
  end

  // reader lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_count <= '0;
    end else begin
      for (int r = 0; r < READERS; r++) begin
        logic [1:0] count;
        count = list_count[r];
        if (return_apply && return_reader == 1'(r)) begin
          count = '0;
        end
        if (start_valid[r]) begin
          list_index[r][0] <= list_index[r][1];
          list_class[r][0] <= list_class[r][1];
          count = count - 1'b1;
        end
        if (taken_kept && taken_reader == 1'(r)) begin
          list_index[r][count[0]] <= pop_desc_index;
          list_class[r][count[0]] <= pending_class_q;
          count = count + 1'b1;
        end
        list_count[r] <= count;
      end
    end
  end

  // the marked frame: in its class with the frames ahead of it counted, held by a reader, or gone
  tclass_t               mark_class_q;
  logic    [ DESC_W-1:0] mark_index_q;
  logic                  mark_listed_q;
  logic                  mark_out_q;
  logic    [COUNT_W-1:0] ahead_q;
  logic                  mark_taken;
  logic                  mark_returned;
  logic    [COUNT_W-1:0] mark_return_place;

  assign mark_taken = taken && mark_listed_q && pending_class_q == mark_class_q && ahead_q == '0;
  assign mark_returned = return_apply && mark_out_q && (return_index[0] == mark_index_q
      || (return_frames[1] && return_index[1] == mark_index_q));
  assign mark_return_place = COUNT_W'(return_index[0] != mark_index_q
      && return_class[0] == return_class[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_q <= 1'b0;
      mark_listed_q <= 1'b0;
      mark_out_q <= 1'b0;
    end else begin
      if (mark_now) begin
        marked_q <= 1'b1;
        mark_listed_q <= 1'b1;
        mark_class_q <= enq_class;
        mark_index_q <= u_queue.alloc_index;
        ahead_q <= queued_q[enq_class] + returned[enq_class] - left[enq_class];
      end else if (mark_listed_q) begin
        if (mark_taken) begin
          mark_listed_q <= 1'b0;
          mark_out_q <= !pop_discard;
        end else begin
          ahead_q <= ahead_q + returned[mark_class_q] - left[mark_class_q];
        end
      end else if (mark_returned) begin
        mark_listed_q <= 1'b1;
        mark_out_q <= 1'b0;
        ahead_q <= mark_return_place;
      end else if (mark_out_q) begin
        for (int r = 0; r < READERS; r++) begin
          if (start_valid[r] && start_index[r] == mark_index_q) begin
            mark_out_q <= 1'b0;
          end
        end
      end
    end
  end

  // The marked frame is taken exactly when every frame of its class ahead of it, those handed
  // back included, has been taken, and no other frame carries its mark.
  always @(posedge clk) begin
    if (rst_n && taken) begin
      assert (pop_desc.length[0] == mark_taken);
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_count
    always @(posedge clk) begin
      if (rst_n) begin
        assert (class_queued[c] == (queued_q[c] != '0));
      end
    end
  end

  // Every index's owner and place in its class, kept beside the queue. The assertions on them
  // below are the invariant that makes the order inductive.
  logic    [DESC_PER_PORT-1:0]              held_q;
  logic    [DESC_PER_PORT-1:0]              listed_q;
  logic    [DESC_PER_PORT-1:0]              out_q;
  tclass_t [DESC_PER_PORT-1:0]              class_q;
  logic    [DESC_PER_PORT-1:0][COUNT_W-1:0] place_q;
  logic    [       DESC_W-1:0]              alloc_index;
  logic                                     release_valid;
  logic    [       DESC_W-1:0]              release_index;

  assign alloc_index   = u_queue.alloc_index;
  assign release_valid = u_queue.release_valid;
  assign release_index = u_queue.release_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= '0;
      listed_q <= '0;
      out_q    <= '0;
    end else begin
      for (int i = 0; i < DESC_PER_PORT; i++) begin
        if (listed_q[i]) begin
          if (taken && class_q[i] == pending_class_q && place_q[i] == '0) begin
            listed_q[i] <= 1'b0;
            out_q[i] <= !pop_discard;
          end else begin
            place_q[i] <= place_q[i] + returned[class_q[i]] - left[class_q[i]];
          end
        end
      end
      for (int r = 0; r < READERS; r++) begin
        if (start_valid[r]) begin
          out_q[start_index[r]] <= 1'b0;
        end
      end
      if (return_apply) begin
        for (int k = 0; k < 2; k++) begin
          if (k == 0 || return_frames[1]) begin
            listed_q[return_index[k]] <= 1'b1;
            out_q[return_index[k]] <= 1'b0;
            place_q[return_index[k]] <= COUNT_W'(k == 1 && return_class[0] == return_class[1]);
          end
        end
      end
      if (release_valid) begin
        held_q[release_index] <= 1'b0;
      end
      if (enq_valid) begin
        held_q[alloc_index]   <= 1'b1;
        listed_q[alloc_index] <= 1'b1;
        class_q[alloc_index]  <= enq_class;
        place_q[alloc_index]  <= queued_q[enq_class] + returned[enq_class] - left[enq_class];
      end
    end
  end

  // The free list's outputs are cut, and it hands out only free indices, as the egress_desc_free
  // jobs prove on the condition that the queue gives back only indices it holds, asserted below.
  always_comb begin
    if (rst_n && u_queue.alloc_ok) begin
      assume (!held_q[alloc_index]);
    end
  end

  // an index is freed only when held, and only once its frame started or was discarded
  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      assert (held_q[release_index] && !listed_q[release_index] && !out_q[release_index]);
    end
  end

  // strengthening
  logic  [DESC_W-1:0] link_entry[DESC_PER_PORT];
  desc_t              desc_entry[DESC_PER_PORT];
  logic               mark_entry[DESC_PER_PORT];

  for (genvar i = 0; i < DESC_PER_PORT; i++) begin : g_entry
    logic [1:0] places;
    logic [2:0] listings;

    assign link_entry[i] = u_queue.u_link_ram.g_flops.mem[i][DUR_W+:DESC_W];
    assign desc_entry[i] = u_queue.u_desc_ram.g_flops.mem[i];
    assign mark_entry[i] = desc_entry[i].length[0];

    // a held index is in its class, with a reader, starting or being freed, and only one of them
    always_comb begin
      places = 2'(listed_q[i]) + 2'(out_q[i]);
      for (int r = 0; r < READERS; r++) begin
        places = places + 2'(u_queue.start_held[r] && u_queue.start_held_index[r] == DESC_W'(i));
      end
      places   = places + 2'(release_valid && release_index == DESC_W'(i));
      listings = '0;
      for (int r = 0; r < READERS; r++) begin
        for (int k = 0; k < 2; k++) begin
          listings = listings + 3'(2'(k) < list_count[r] && list_index[r][k] == DESC_W'(i));
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        assert (places == 2'(held_q[i]));
        assert (listings == 3'(out_q[i]));
        if (listed_q[i] || out_q[i]) begin
          assert (mark_entry[i] == (marked_q && (mark_listed_q || mark_out_q)
              && mark_index_q == DESC_W'(i)));
        end
        if (listed_q[i]) begin
          assert (place_q[i] < queued_q[class_q[i]]);
          for (int j = i + 1; j < DESC_PER_PORT; j++) begin
            if (listed_q[j] && class_q[j] == class_q[i]) begin
              assert (place_q[j] != place_q[i]);
            end
          end
          if (place_q[i] != queued_q[class_q[i]] - 1'b1) begin
            assert (listed_q[link_entry[i]]);
            assert (class_q[link_entry[i]] == class_q[i]);
            assert (place_q[link_entry[i]] == place_q[i] + 1'b1);
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic [ DESC_W-1:0] head;
    logic [ DESC_W-1:0] tail;
    logic [COUNT_W-1:0] listed;
    logic               held_out;
    logic [ DESC_W-1:0] newest_out;

    assign head = u_queue.head[c];
    assign tail = u_queue.tail[c];

    always_comb begin
      listed = '0;
      for (int i = 0; i < DESC_PER_PORT; i++) begin
        listed = listed + COUNT_W'(listed_q[i] && class_q[i] == tclass_t'(c));
      end
    end

    // the newest frame of the class that a reader holds
    always_comb begin
      held_out   = 1'b0;
      newest_out = '0;
      for (int r = 0; r < READERS; r++) begin
        for (int k = 0; k < 2; k++) begin
          if (2'(k) < list_count[r] && list_class[r][k] == tclass_t'(c)) begin
            held_out   = 1'b1;
            newest_out = list_index[r][k];
          end
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        assert (u_queue.count[c] == queued_q[c]);
        assert (listed == queued_q[c]);
        if (u_queue.tail_live[c]) begin
          assert (held_q[tail] && class_q[tail] == tclass_t'(c));
        end
        if (queued_q[c] != '0) begin
          assert (listed_q[head] && class_q[head] == tclass_t'(c) && place_q[head] == '0);
          assert (listed_q[tail] && class_q[tail] == tclass_t'(c));
          assert (place_q[tail] == queued_q[c] - 1'b1);
          assert (u_queue.tail_live[c]);
        end
        if (held_out) begin
          if (queued_q[c] != '0) begin
            assert (link_entry[newest_out] == head);
          end else begin
            assert (tail == newest_out && u_queue.tail_live[c]);
          end
        end
      end
    end
  end

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    always @(posedge clk) begin
      if (rst_n) begin
        assert (list_count[r] != 2'd3);
        for (int k = 0; k < 2; k++) begin
          if (2'(k) < list_count[r]) begin
            assert (out_q[list_index[r][k]]);
            assert (class_q[list_index[r][k]] == list_class[r][k]);
            for (int j = 0; j < 2; j++) begin
              assert (!(2'(j) < list_count[1-r] && list_class[1-r][j] == list_class[r][k]));
            end
          end
        end
        if (list_count[r] == 2'd2 && list_class[r][0] == list_class[r][1]) begin
          assert (link_entry[list_index[r][0]] == list_index[r][1]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (marked_q || !(mark_listed_q || mark_out_q));
      assert (!(mark_listed_q && mark_out_q));
      if (mark_listed_q) begin
        assert (listed_q[mark_index_q] && class_q[mark_index_q] == mark_class_q);
        assert (place_q[mark_index_q] == ahead_q);
      end
      if (mark_out_q) begin
        assert (out_q[mark_index_q] && class_q[mark_index_q] == mark_class_q);
      end
      if (u_queue.pending) begin
        assert (queued_q[pending_class_q] != '0);
        assert (u_queue.pending_class == pending_class_q);
        assert (u_queue.pending_index == u_queue.head[pending_class_q]);
        assert (pop_desc.length[0] == mark_entry[u_queue.pending_index]);
        if (u_queue.pending_stale) begin
          assert (queued_q[pending_class_q] > COUNT_W'(1));
          assert (u_queue.stale_link == link_entry[u_queue.pending_index]);
        end else if (queued_q[pending_class_q] > COUNT_W'(1)) begin
          assert (u_queue.link_read_data == link_entry[u_queue.pending_index]);
        end
      end
    end
  end

endmodule
