module nt_egress_queue
  import nt_pkg::*;
  import nt_sched_pkg::*;
#(
    parameter  int DESC_COUNT = DESC_PER_PORT,
    localparam int DESC_INDEX_W    = $clog2(DESC_COUNT),
    localparam int COUNT_W    = DESC_INDEX_W + 1,
    localparam int DESC_BITS  = $bits(desc_t)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enq_valid,
    input  tclass_t                    enq_class,
    input  desc_t                      enq_desc,
    output logic                       desc_avail,
    output logic    [ NUM_CLASSES-1:0] class_ready,
    output logic    [ NUM_CLASSES-1:0] class_queued,
    input  logic                       pop_valid,
    input  tclass_t                    pop_class,
    input  logic                       pop_commit,
    input  logic                       pop_discard,
    output desc_t                      pop_desc,
    output logic    [DESC_INDEX_W-1:0] pop_desc_index,
    output logic    [       DUR_W-1:0] head_duration [NUM_CLASSES],

    // frames that started on their MAC, whose descriptors are now free
    input logic [1:0]                   start_valid,
    input logic [1:0][DESC_INDEX_W-1:0] start_index,

    // frames handed back unstarted, the older one first
    input  logic                            return_valid,
    input  logic    [1:0]                   return_frames,
    input  tclass_t [1:0]                   return_class,
    input  logic    [1:0][DESC_INDEX_W-1:0] return_index,
    input  logic    [1:0][       LEN_W-1:0] return_length,
    output logic                            return_apply
);

  logic    [DESC_INDEX_W-1:0] head               [NUM_CLASSES];
  logic    [DESC_INDEX_W-1:0] tail               [NUM_CLASSES];
  logic    [     COUNT_W-1:0] count              [NUM_CLASSES];

  // a pop reads the head and takes effect in the next cycle, if the scheduler commits it
  logic                       pending;
  tclass_t                    pending_class;
  logic    [DESC_INDEX_W-1:0] pending_index;
  logic                       pending_stale;
  logic    [DESC_INDEX_W-1:0] stale_link;
  logic    [       DUR_W-1:0] stale_duration;
  logic                       pop_taken;

  logic                       alloc_ok;
  logic    [DESC_INDEX_W-1:0] alloc_index;
  logic                       release_valid;
  logic    [DESC_INDEX_W-1:0] release_index;
  logic    [     COUNT_W-1:0] free_count;
  logic                       enq_write;
  logic    [DESC_INDEX_W-1:0] link_read_data;
  logic    [       DUR_W-1:0] link_read_duration;
  logic    [       DUR_W-1:0] enq_duration;
  logic    [DESC_INDEX_W-1:0] pop_index;
  logic                       same_class;

  // the tail of a class keeps its link entry while its descriptor is held, popped or not, so that
  // a frame handed back finds the frames enqueued after it
  logic    [ NUM_CLASSES-1:0] tail_live;

  assign enq_write = enq_valid && alloc_ok;
  assign pop_index = head[pop_class];
  assign pop_taken = pending && pop_commit;
  assign same_class = enq_write && pop_taken && enq_class == pending_class;

  // the link of a frame also carries its successor's guard duration, so the new head's
  // duration is known in the cycle the head moves
  assign enq_duration = wire_duration(enq_desc.length, SELECT_EXTRA_BYTES, SELECT_LEAD_NS);

  nt_egress_desc_free #(
      .DESC_COUNT(DESC_COUNT)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (enq_valid),
      .alloc_ok     (alloc_ok),
      .alloc_index  (alloc_index),
      .release_valid(release_valid),
      .release_index(release_index),
      .free_count   (free_count)
  );

  // The copy admitted in the cycle before arrives now and is not yet in the count, so an
  // admission in this cycle needs a second free descriptor.
  assign desc_avail = enq_valid ? free_count >= COUNT_W'(2) : free_count != '0;

  // descriptors and their links
  nt_ram_1r1w #(
      .DEPTH(DESC_COUNT),
      .WIDTH(DESC_BITS)
  ) u_desc_ram (
      .clk            (clk),
      .write_enable   (enq_write),
      .write_addr     (alloc_index),
      .write_data     (enq_desc),
      .write_all_tiles(1'b0),
      .read_enable    (pop_valid),
      .read_addr      (pop_index),
      .read_data      (pop_desc)
  );

  nt_ram_1r1w #(
      .DEPTH(DESC_COUNT),
      .WIDTH(DESC_INDEX_W + DUR_W)
  ) u_link_ram (
      .clk            (clk),
      .write_enable   (enq_write && tail_live[enq_class]),
      .write_addr     (tail[enq_class]),
      .write_data     ({alloc_index, enq_duration}),
      .write_all_tiles(1'b0),
      .read_enable    (pop_valid),
      .read_addr      (pop_index),
      .read_data      ({link_read_data, link_read_duration})
  );

  // An enqueue to a class of one frame writes the link entry that a pop of that class reads in
  // the same cycle, and the read returns the old entry, so the new link is kept aside.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_stale <= 1'b0;
    end else begin
      pending <= pop_valid;
      pending_stale <= pop_valid && enq_write && enq_class == pop_class
          && count[pop_class] == COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      pending_class <= pop_class;
      pending_index <= pop_index;
    end
    if (enq_write) begin
      stale_link <= alloc_index;
      stale_duration <= enq_duration;
    end
  end

  // A discarded frame frees its descriptor once its pop takes effect, and a sent frame once its
  // MAC takes the sop beat, because until then it can be handed back. A start waits here while a
  // discard or the other reader's start goes first.
  logic                    discard_release;
  logic [             1:0] start_held;
  logic [DESC_INDEX_W-1:0] start_held_index[2];
  logic [             1:0] start_release;

  assign discard_release  = pop_taken && pop_discard;
  assign start_release[0] = !discard_release && start_held[0];
  assign start_release[1] = !discard_release && !start_held[0] && start_held[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_held <= '0;
      release_valid <= 1'b0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (start_valid[k]) begin
          start_held[k] <= 1'b1;
        end else if (start_release[k]) begin
          start_held[k] <= 1'b0;
        end
      end
      release_valid <= discard_release || start_held != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (start_valid[k]) begin
        start_held_index[k] <= start_index[k];
      end
    end
    if (discard_release) begin
      release_index <= pending_index;
    end else if (start_release[0]) begin
      release_index <= start_held_index[0];
    end else begin
      release_index <= start_held_index[1];
    end
  end

  assign pop_desc_index = pending_index;

  // a tail stays live until its descriptor is released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_live <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (enq_write && enq_class == tclass_t'(c)) begin
          tail_live[c] <= 1'b1;
        end else if (release_valid && release_index == tail[c]) begin
          tail_live[c] <= 1'b0;
        end
      end
    end
  end

  // Frames handed back go to the head of their class, ahead of the frames left in it, and their
  // links still lead there. The scheduler pops nothing while a return waits, so the return
  // meets no pop in flight.
  logic [DUR_W-1:0] return_duration[          2];
  logic [      1:0] return_to      [NUM_CLASSES];

  assign return_apply = return_valid && !pending;

  for (genvar k = 0; k < 2; k++) begin : g_return_duration
    assign return_duration[k] = wire_duration(
        return_length[k], SELECT_EXTRA_BYTES, SELECT_LEAD_NS
    );
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int k = 0; k < 2; k++) begin
        return_to[c][k] = return_apply && return_frames[k] && return_class[k] == tclass_t'(c);
      end
    end
  end

  // class lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count[c] <= count[c] + COUNT_W'(enq_write && enq_class == tclass_t'(c))
            - COUNT_W'(pop_taken && pending_class == tclass_t'(c)) + COUNT_W'(return_to[c][0])
            + COUNT_W'(return_to[c][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_taken && count[pending_class] > COUNT_W'(1)) begin
      head[pending_class] <= pending_stale ? stale_link : link_read_data;
      head_duration[pending_class] <= pending_stale ? stale_duration : link_read_duration;
    end
    if (enq_write) begin
      tail[enq_class] <= alloc_index;
      if (count[enq_class] == '0 || (same_class && count[enq_class] == COUNT_W'(1))) begin
        head[enq_class] <= alloc_index;
        head_duration[enq_class] <= enq_duration;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (return_to[c][0]) begin
        head[c] <= return_index[0];
        head_duration[c] <= return_duration[0];
      end else if (return_to[c][1]) begin
        head[c] <= return_index[1];
        head_duration[c] <= return_duration[1];
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ready
    assign class_queued[c] = count[c] != '0;
    assign class_ready[c]  = class_queued[c] && !(pop_taken && pending_class == tclass_t'(c));
  end

endmodule
