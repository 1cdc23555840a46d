module nt_egress_queue_check
  import nt_pkg::*;
#(
    parameter int DESC_COUNT = DESC_PER_PORT,
    localparam int DESC_INDEX_W = $clog2(DESC_COUNT),
    localparam int COUNT_W = DESC_INDEX_W + 1,
    localparam int SEQ_W = 16
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         enq_valid,
    input logic                                         alloc_ok,
    input logic    [DESC_INDEX_W-1:0]                   alloc_index,
    input tclass_t                                      enq_class,
    input logic                                         pop_valid,
    input tclass_t                                      pop_class,
    input logic    [DESC_INDEX_W-1:0]                   pop_index,
    input logic                                         pop_taken,
    input tclass_t                                      pending_class,
    input logic    [ NUM_CLASSES-1:0]                   class_ready,
    input logic                                         release_valid,
    input logic    [DESC_INDEX_W-1:0]                   release_index,
    input logic    [     COUNT_W-1:0]                   free_count,
    input logic                                         return_apply,
    input logic    [             1:0]                   return_frames,
    input tclass_t [             1:0]                   return_class,
    input logic    [             1:0][DESC_INDEX_W-1:0] return_index,
    input logic    [             1:0]                   start_valid,
    input logic    [             1:0]                   start_held,
    input logic    [             1:0]                   start_release
);

  // shadow state: which indices are held and the order of each class
  logic             held   [ DESC_COUNT];
  logic [SEQ_W-1:0] order  [ DESC_COUNT];
  logic [SEQ_W-1:0] enq_seq[NUM_CLASSES];
  logic [SEQ_W-1:0] pop_seq[NUM_CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DESC_COUNT; i++) held[i] <= 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        enq_seq[c] <= '0;
        pop_seq[c] <= '0;
      end
    end else begin
      if (release_valid) held[release_index] <= 1'b0;
      if (enq_valid && alloc_ok) begin
        held[alloc_index]  <= 1'b1;
        order[alloc_index] <= enq_seq[enq_class];
        enq_seq[enq_class] <= enq_seq[enq_class] + 1'b1;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pop_seq[c] <= pop_seq[c] + SEQ_W'(pop_taken && pending_class == tclass_t'(c))
            - SEQ_W'(return_apply && return_frames[0] && return_class[0] == tclass_t'(c))
            - SEQ_W'(return_apply && return_frames[1] && return_class[1] == tclass_t'(c));
      end
    end
  end

  enqueue_finds_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> alloc_ok)
  else $error("enqueue with no free descriptor");

  allocated_index_free :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid && alloc_ok |-> !held[alloc_index])
  else $error("descriptor %0d handed out twice", alloc_index);

  released_index_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> held[release_index])
  else $error("descriptor %0d freed twice", release_index);

  // a pop takes effect only in the cycle after its read
  taken_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_taken |-> $past(pop_valid))
  else $error("pop taken with no read");

  pop_from_ready_class :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> class_ready[pop_class])
  else $error("pop of class %0d with no known head", pop_class);

  pop_in_enqueue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> held[pop_index] && order[pop_index] == pop_seq[pop_class])
  else $error("class %0d left out of enqueue order", pop_class);

  // A frame handed back is the last one popped of its class, the older of two first, and it is
  // popped again ahead of the rest of its class by the order check above. Its descriptor stays
  // held from its pop to its return.
  logic [1:0][SEQ_W-1:0] return_order;

  assign return_order[0] = pop_seq[return_class[0]] - SEQ_W'(1)
      - SEQ_W'(return_frames[1] && return_class[1] == return_class[0]);
  assign return_order[1] = pop_seq[return_class[1]] - SEQ_W'(1);

  for (genvar k = 0; k < 2; k++) begin : g_return
    returned_last_popped :
    assert property (@(posedge clk) disable iff (!rst_n)
        return_apply && return_frames[k]
        |-> held[return_index[k]] && order[return_index[k]] == return_order[k])
    else $error("class %0d frame handed back out of its order", return_class[k]);
  end

  returned_older_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_apply |-> return_frames[0] && !pop_valid && !pop_taken)
  else $error("return meets a pop or names no frame");

  // a start's descriptor waits at most for a discard and the other reader's start
  for (genvar k = 0; k < 2; k++) begin : g_start
    start_release_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid[k] |-> !start_held[k] || start_release[k])
    else $error("start of reader %0d lost its descriptor", k);
  end

  free_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= COUNT_W'(DESC_COUNT));

  // descriptors held, counted from the hand-outs and the frees
  logic [COUNT_W-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + COUNT_W'(enq_valid && alloc_ok) - COUNT_W'(release_valid);
    end
  end

  free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count == COUNT_W'(DESC_COUNT) - held_count)
  else $error("free count %0d with %0d descriptors held", free_count, held_count);

  // descriptors in their class lists, from enqueues, pops taken and frames handed back
  logic                    listed     [DESC_COUNT];
  logic [DESC_INDEX_W-1:0] read_index;

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      read_index <= pop_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DESC_COUNT; i++) listed[i] <= 1'b0;
    end else begin
      if (pop_taken) listed[read_index] <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (return_apply && return_frames[k]) listed[return_index[k]] <= 1'b1;
      end
      if (enq_valid && alloc_ok) listed[alloc_index] <= 1'b1;
    end
  end

  released_out_of_class :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !listed[release_index])
  else $error("descriptor %0d freed while in its class", release_index);

  free_gives_one :
  assert property (@(posedge clk) disable iff (!rst_n) free_count != '0 |-> alloc_ok)
  else $error("no descriptor to hand out with %0d free", free_count);

endmodule
