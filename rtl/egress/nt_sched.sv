module nt_sched
  import nt_pkg::*;
#(
    parameter bit HAS_PREEMPTABLE = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tx_enable,
    input  logic    [NUM_CLASSES-1:0] preemptable_classes,
    input  logic                      link_fault,
    input  logic    [NUM_CLASSES-1:0] class_ready,
    input  logic    [NUM_CLASSES-1:0] class_eligible,
    input  logic    [NUM_CLASSES-1:0] express_held,
    input  logic    [NUM_CLASSES-1:0] preemptable_held,
    output logic                      pop_valid,
    output tclass_t                   pop_class,
    output logic                      pop_commit,
    input  desc_t                     pop_desc,
    input  logic    [            1:0] want_frame,
    input  logic    [            1:0] want_discard,
    input  logic    [            1:0] take_pick,
    input  logic    [            1:0] flushing,
    input  logic                      return_busy,
    output logic    [            1:0] load,
    output logic    [            1:0] peek,
    output desc_t                     load_desc,
    output tclass_t                   load_class,
    output logic                      load_discard,
    output logic                      drop_link,
    output logic                      preemptable_picked
);

  localparam int EXPRESS = 0;
  localparam int PREEMPTABLE = 1;

  function automatic tclass_t highest(input logic [NUM_CLASSES-1:0] classes);
    tclass_t result = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (classes[c]) begin
        result = tclass_t'(c);
      end
    end
    return result;
  endfunction

  logic [NUM_CLASSES-1:0] express_ready;
  logic [NUM_CLASSES-1:0] preemptable_ready;
  logic [            1:0] can_take;
  logic [            1:0] picked;
  logic                   pick_express;
  logic                   pick_preemptable;

  logic [NUM_CLASSES-1:0] ready;

  // A class is picked for one reader only while the other holds none of its frames, which
  // matters only after a change of PREEMPT_CLASSES. Otherwise a frame handed back by one reader
  // could link to a frame that the other has already sent.
  assign ready = class_ready & class_eligible;
  assign express_ready = HAS_PREEMPTABLE ? ready & ~preemptable_classes & ~preemptable_held : ready;
  assign preemptable_ready = HAS_PREEMPTABLE ? ready & preemptable_classes & ~express_held : '0;

  // A reader may ask while the frame ahead of it waits for its MAC. Its pick then takes effect
  // only if the MAC took that frame's sop beat in the pick cycle, and otherwise the reader asks
  // again. A reader whose pick took effect still shows its request until the load lands. A
  // reader that is handing its frames back takes nothing, and while the frames go back to the
  // queue no class is picked, so that every pick sees the heads they restore.
  // A pick that lapses still shows its descriptor to the reader (peek), which reads the frame's
  // cells ahead and keeps them if the pick at the start takes the same frame.
  logic [1:0] committed;

  assign committed = picked & ~flushing & ({2{load_discard}} | take_pick);
  assign peek = picked & ~flushing & ~committed;
  assign pop_commit = committed != '0;
  assign can_take = (link_fault ? want_discard : want_frame) & ~committed
      & {2{tx_enable && !return_busy}};

  assign pick_express = can_take[EXPRESS] && express_ready != '0;
  assign pick_preemptable = !pick_express && can_take[PREEMPTABLE] && preemptable_ready != '0;

  assign pop_valid = pick_express || pick_preemptable;
  assign pop_class = pick_express ? highest(express_ready) : highest(preemptable_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked <= '0;
      load_discard <= 1'b0;
      load_class <= '0;
    end else begin
      picked <= {pick_preemptable, pick_express};
      if (pop_valid) begin
        load_discard <= link_fault;
        load_class   <= pop_class;
      end
    end
  end

  assign load = committed;
  assign preemptable_picked = picked[PREEMPTABLE];
  assign load_desc = pop_desc;
  assign drop_link = pop_commit && load_discard;

endmodule
