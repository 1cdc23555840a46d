interface nt_egress_channel_if #(
    parameter int DESC_INDEX_W = nt_pkg::DESC_W
);
  import nt_pkg::*;
  import nt_sched_pkg::*;

  // frames handed to the reader, and the descriptors of lapsed picks
  logic                                            load;
  logic                                            peek;
  desc_t                                           desc;
  logic       [DESC_INDEX_W-1:0]                   index;
  tclass_t                                         tclass;
  logic                                            discard;
  logic                                            fresh;

  // frames reaching the head are discarded: a link fault with transmit enabled
  logic                                            discarding;

  // picks and starts
  logic                                            want_frame;
  logic                                            want_discard;
  logic                                            take_pick;
  logic                                            withdrawing;
  logic                                            start_valid;
  logic       [DESC_INDEX_W-1:0]                   start_index;

  // frames given back to the queue
  logic                                            return_valid;
  logic       [             1:0]                   return_frames;
  tclass_t    [             1:0]                   return_class;
  logic       [             1:0][DESC_INDEX_W-1:0] return_index;
  logic       [             1:0][       LEN_W-1:0] return_length;
  logic                                            return_done;

  // frames held by the channel and the beats its MAC takes
  tclass_t                                         head_class;
  logic                                            sending;
  logic       [ NUM_CLASSES-1:0]                   held;
  logic                                            beat_taken;
  logic                                            beat_sop;
  logic                                            beat_eop;
  logic       [             3:0]                   beat_bytes;

  // gate states for the start permit
  logic       [ NUM_CLASSES-1:0]                   gate_open;
  time_left_t [ NUM_CLASSES-1:0]                   gate_close;

  modport dest(
      output load, peek, desc, index, tclass, discard, fresh, discarding, return_done, gate_open,
      gate_close,
      input want_frame, want_discard, take_pick, withdrawing, start_valid, start_index,
      return_valid, return_frames, return_class, return_index, return_length, head_class, sending,
      held, beat_taken, beat_sop, beat_eop, beat_bytes
  );
  modport channel(
      input load, peek, desc, index, tclass, discard, fresh, discarding, return_done, gate_open,
      gate_close,
      output want_frame, want_discard, take_pick, withdrawing, start_valid, start_index,
      return_valid, return_frames, return_class, return_index, return_length, head_class, sending,
      held, beat_taken, beat_sop, beat_eop, beat_bytes
  );
endinterface
