module nt_sched_track
  import nt_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      load,
    input  tclass_t                   load_class,
    input  logic                      load_discard,
    input  logic                      taken,
    input  logic                      taken_eop,
    input  logic                      undo,
    input  logic    [            1:0] undo_frames,
    output tclass_t                   head_class,
    output logic                      sending,
    output logic    [NUM_CLASSES-1:0] held_classes
);

  // frames handed to the reader and not yet ended: the one sending, the next one and, for
  // short frames, one more
  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);

  tclass_t             classes    [DEPTH];
  logic    [DEPTH-1:0] used;
  logic    [PTR_W-1:0] write_ptr;
  logic    [PTR_W-1:0] read_ptr;
  logic                push;
  logic                pop;

  // frames handed back unstarted are the newest entries, and they leave from the write side
  logic    [PTR_W-1:0] undo_count;
  logic    [PTR_W-1:0] undo_ptr;

  function automatic logic [PTR_W-1:0] entry_age(input logic [PTR_W-1:0] entry,
                                                 input logic [PTR_W-1:0] first);
    return entry - first;
  endfunction

  assign push = load && !load_discard;
  assign pop = taken && taken_eop;
  assign undo_count = undo ? PTR_W'(undo_frames[0]) + PTR_W'(undo_frames[1]) : '0;
  assign undo_ptr = write_ptr - undo_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
      sending <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end else begin
        write_ptr <= undo_ptr;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      for (int e = 0; e < DEPTH; e++) begin
        if (push && write_ptr == PTR_W'(e)) begin
          used[e] <= 1'b1;
        end else if (pop && read_ptr == PTR_W'(e)) begin
          used[e] <= 1'b0;
        end else if (entry_age(PTR_W'(e), undo_ptr) < undo_count) begin
          used[e] <= 1'b0;
        end
      end
      if (taken) begin
        sending <= !taken_eop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      classes[write_ptr] <= load_class;
    end
  end

  assign head_class = classes[read_ptr];

  always_comb begin
    held_classes = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (used[e]) begin
        held_classes[classes[e]] = 1'b1;
      end
    end
  end

endmodule
