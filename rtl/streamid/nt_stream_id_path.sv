module nt_stream_id_path
  import nt_pkg::*;
  import nt_stream_id_pkg::*;
#(
    parameter  int BUCKETS  = 512,
    localparam int BUCKET_W = $clog2(BUCKETS),
    localparam int POS_W    = 1 + BUCKET_W + SLOT_W
) (
    input  logic                          clk,
    // first victim, in the cycle the new key's buckets come out of the table
    input  logic                          start,
    input  logic           [BUCKET_W-1:0] first_bucket,
    input  logic           [  SLOT_W-1:0] first_slot,
    input  logic           [        31:0] start_mix,
    input  stream_bucket_t [    WAYS-1:0] bucket_data,
    output logic           [   POS_W-1:0] first_pos,
    // the victim's bucket in the other way
    input  logic                          hash,
    output logic           [BUCKET_W-1:0] next_bucket,
    // kick step, in the cycle that bucket comes out of the table
    input  logic                          step,
    output logic                          step_free,
    output logic                          step_more,
    // moves, last victim first
    input  logic                          move_read,
    input  logic                          move_write,
    output logic                          move_last,
    output logic           [   POS_W-1:0] move_dest,
    output stream_entry_t                 move_entry
);

  typedef struct packed {
    logic                way;
    logic [BUCKET_W-1:0] bucket;
    logic [SLOT_W-1:0]   slot;
  } position_t;

  typedef logic [BUCKET_SLOTS-1:0] slot_mask_t;

  position_t      [     KICK_LIMIT-1:0] path;
  logic           [         KICK_W-1:0] path_len;
  logic                                 way_now;
  stream_key_t                          victim_key;
  logic           [SLOT_W+BUCKET_W-1:0] remainder;
  position_t                            free_pos;
  logic           [         KICK_W-1:0] move_index;
  logic                                 next_way;

  stream_bucket_t                       step_bucket;
  slot_mask_t                           step_free_mask;
  slot_mask_t                           step_on_path;
  logic                                 step_victim_any;
  logic           [         SLOT_W-1:0] step_start;
  logic           [         SLOT_W-1:0] step_victim;
  logic           [         SLOT_W-1:0] step_free_slot;
  logic                                 extend;

  logic                                 path_write;
  logic           [         KICK_W-2:0] path_write_addr;
  stream_entry_t                        path_write_entry;

  assign next_way = !way_now;
  assign next_bucket = remainder[BUCKET_W-1:0];
  assign first_pos = path[0];

  // The victim is the first slot from the step's start slot that is not on the path. The start
  // slot mixes the remainder bits above the bucket with a pair of bits of the new key's way 1
  // remainder, so walks through one bucket do not all begin at one slot.
  assign step_start = remainder[BUCKET_W+:SLOT_W] ^ start_mix[SLOT_W*path_len[$clog2(
      START_STEPS
  )-1:0]+:SLOT_W];

  always_comb begin
    step_bucket = bucket_data[next_way];
    for (int slot = 0; slot < BUCKET_SLOTS; slot++) begin
      step_free_mask[slot] = !step_bucket[slot].valid;
    end
    step_free_slot = '0;
    for (int slot = BUCKET_SLOTS - 1; slot >= 0; slot--) begin
      if (step_free_mask[slot]) begin
        step_free_slot = SLOT_W'(slot);
      end
    end
    step_on_path = '0;
    for (int index = 0; index < KICK_LIMIT; index++) begin
      if (KICK_W'(index) < path_len && path[index].way == next_way &&
          path[index].bucket == next_bucket) begin
        step_on_path[path[index].slot] = 1'b1;
      end
    end
    step_victim_any = 1'b0;
    step_victim = '0;
    for (int offset = BUCKET_SLOTS - 1; offset >= 0; offset--) begin
      if (!step_on_path[step_start+SLOT_W'(offset)]) begin
        step_victim_any = 1'b1;
        step_victim = step_start + SLOT_W'(offset);
      end
    end
  end

  assign step_free = step_free_mask != '0;
  assign step_more = path_len != KICK_W'(KICK_LIMIT) && step_victim_any;
  assign extend = step && !step_free && step_more;

  // victims are kept for the moves, so moving reads nothing from the table
  always_comb begin
    path_write = start || extend;
    path_write_addr = start ? '0 : path_len[KICK_W-2:0];
    path_write_entry = start ? bucket_data[0][first_slot] : step_bucket[step_victim];
  end

  nt_ram_1r1w #(
      .DEPTH(KICK_LIMIT),
      .WIDTH($bits(stream_entry_t))
  ) u_victims (
      .clk            (clk),
      .write_enable   (path_write),
      .write_addr     (path_write_addr),
      .write_data     (path_write_entry),
      .write_all_tiles(1'b0),
      .read_enable    (move_read),
      .read_addr      (move_index[KICK_W-2:0]),
      .read_data      (move_entry)
  );

  always_ff @(posedge clk) begin
    if (hash) begin
      remainder <= way_now ? (SLOT_W + BUCKET_W)'(key_crc(key_vector(victim_key), WAY0_POLY)) :
          (SLOT_W + BUCKET_W)'(key_crc(key_vector(victim_key), WAY1_POLY));
    end
  end

  // path positions
  always_ff @(posedge clk) begin
    if (start) begin
      path[0] <= '{way: 1'b0, bucket: first_bucket, slot: first_slot};
      path_len <= KICK_W'(1);
      way_now <= 1'b0;
      victim_key <= bucket_data[0][first_slot].key;
    end else if (step && step_free) begin
      free_pos   <= '{way: next_way, bucket: next_bucket, slot: step_free_slot};
      move_index <= path_len - 1'b1;
    end else if (extend) begin
      path[path_len[KICK_W-2:0]] <= '{way: next_way, bucket: next_bucket, slot: step_victim};
      path_len <= path_len + 1'b1;
      way_now <= next_way;
      victim_key <= step_bucket[step_victim].key;
    end else if (move_write) begin
      move_index <= move_index - 1'b1;
    end
  end

  assign move_last = move_index == '0;
  assign move_dest = (move_index == path_len - 1'b1) ? free_pos : path[move_index+1'b1];

endmodule
