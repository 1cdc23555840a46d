module nt_stream_id
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_stream_id_pkg::*;
#(
    // ports the build does not have keep their configuration registers, unused
    /* verilator lint_off UNUSEDPARAM */
    parameter int NUM_PORTS = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter int STREAM_TABLE_SIZE = 4096
) (
    input  logic                clk,
    input  logic                rst_n,
           nt_reg_bus_if.device bus,
    // cycle 0: the picked request and the slot's maintenance operation
    input  logic                in_valid,
    input  ingress_req_t        in_req,
    // the unit reads only the command fields of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_op_t           op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                maint_slot,
    output logic                rsp_valid,
    output tbl_rsp_t            rsp,
    // cycle 1: the classified VID
    input  vid_t                in_vid,
    // cycle 7: the lookup result of the frame picked in cycle 0
    output logic                out_hit,
    output stream_result_t      out_result,
    output logic                irq_table,
    output logic                clear_done
);

  localparam int BUCKETS = STREAM_TABLE_SIZE / (WAYS * BUCKET_SLOTS);
  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int ENTRY_W = $bits(stream_entry_t);
  localparam int RECORD_W = $bits(stream_record_t);
  localparam int CLEAR_W = $clog2(STREAM_TABLE_SIZE);
  localparam int CLEAR_ROWS = ram_clear_rows(STREAM_TABLE_SIZE);

  logic                                           cmd_valid;
  id_port_cfg_t   [   MAX_DEST-1:0]               port_cfg;
  logic           [           31:0]               key_ctrl_reg;
  logic           [           31:0]               key_ports_reg;
  logic           [   STREAM_W-1:0]               key_handle_reg;
  logic                                           load_valid;
  logic           [           31:0]               load_ctrl;
  logic           [           31:0]               load_ports;
  logic           [   STREAM_W-1:0]               load_handle;
  logic                                           load_entry_valid;
  logic           [    COUNT_W-1:0]               entry_count;
  logic           [      STASH_W:0]               stash_count;

  logic                                           clearing;
  logic           [    CLEAR_W-1:0]               clear_index;
  logic           [            1:0]               slot_delay;
  logic                                           read_free;
  logic           [            4:0]               record_delay;
  logic                                           record_read_free;

  logic                                           lookup_read;
  logic           [       WAYS-1:0][BUCKET_W-1:0] lookup_bucket;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [ CANDIDATES-1:0]               lookup_match;
  logic                                           find_valid;
  logic           [ CANDIDATES-1:0]               find_match;
  logic                                           engine_idle;
  logic                                           engine_moving;
  logic                                           engine_victim;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           lookup_record_read;
  logic           [   STREAM_W-1:0]               lookup_record_addr;

  logic                                           engine_read;
  logic           [       WAYS-1:0][BUCKET_W-1:0] engine_bucket;
  logic                                           engine_write;
  logic                                           engine_write_way;
  logic           [   BUCKET_W-1:0]               engine_write_bucket;
  logic           [     SLOT_W-1:0]               engine_write_slot;
  stream_entry_t                                  engine_write_entry;
  logic                                           stash_write;
  logic           [    STASH_W-1:0]               stash_slot;
  stream_entry_t                                  stash_entry;
  logic                                           engine_record_read;
  logic                                           engine_record_write;
  logic           [   STREAM_W-1:0]               engine_record_addr;
  stream_record_t                                 engine_record_data;

  stream_bucket_t [       WAYS-1:0]               bucket_data;
  stream_entry_t  [STASH_SLOTS-1:0]               stash;
  logic           [STASH_SLOTS-1:0]               stash_valid;
  stream_entry_t  [STASH_SLOTS-1:0]               stash_data;
  stream_record_t                                 record_data;
  logic                                           record_read;
  logic           [    CLEAR_W-1:0]               record_read_addr;
  logic                                           record_write;
  logic           [    CLEAR_W-1:0]               record_write_addr;
  stream_record_t                                 record_write_data;

  assign cmd_valid = op.kind == MAINT_UNIT_CMD && op.table_id == TBL_STREAM;

  nt_stream_id_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .bus             (bus),
      .port_cfg        (port_cfg),
      .key_ctrl_reg    (key_ctrl_reg),
      .key_ports_reg   (key_ports_reg),
      .key_handle_reg  (key_handle_reg),
      .load_valid      (load_valid),
      .load_ctrl       (load_ctrl),
      .load_ports      (load_ports),
      .load_handle     (load_handle),
      .load_entry_valid(load_entry_valid),
      .entry_count     (entry_count),
      .stash_count     (stash_count)
  );

  // valid bits and handle records are cleared after reset, one row of every tile a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == CLEAR_W'(CLEAR_ROWS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign clear_done = !clearing;

  // A maintenance slot leaves the table read port free two cycles later and the record read
  // port five cycles later, when the slot would have reached those reads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_delay   <= '0;
      record_delay <= '0;
    end else begin
      slot_delay   <= {slot_delay[0], maint_slot};
      record_delay <= {record_delay[3:0], maint_slot};
    end
  end

  assign read_free = slot_delay[1];
  assign record_read_free = record_delay[4];

  nt_stream_id_lookup #(
      .BUCKETS(BUCKETS)
  ) u_lookup (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_req     (in_req),
      .in_vid     (in_vid),
      .port_cfg   (port_cfg),
      .read       (lookup_read),
      .read_bucket(lookup_bucket),
      .bucket_data(bucket_data),
      .stash      (stash),
      .match      (lookup_match),
      .record_read(lookup_record_read),
      .record_addr(lookup_record_addr),
      .record_data(record_data),
      .out_hit    (out_hit),
      .out_result (out_result)
  );

  nt_stream_id_engine #(
      .TABLE_SIZE(STREAM_TABLE_SIZE)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (!clearing),
      .cmd_valid        (cmd_valid),
      .cmd_op           (op.op),
      .cmd_index        (op.index),
      .cmd_data         (op.data),
      .cmd_ctrl         (key_ctrl_reg),
      .cmd_ports        (key_ports_reg),
      .cmd_handle       (key_handle_reg),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .load_valid       (load_valid),
      .load_ctrl        (load_ctrl),
      .load_ports       (load_ports),
      .load_handle      (load_handle),
      .load_entry_valid (load_entry_valid),
      .irq              (irq_table),
      .entry_count      (entry_count),
      .stash_count      (stash_count),
      .read_free        (read_free),
      .read             (engine_read),
      .read_bucket      (engine_bucket),
      .bucket_data      (bucket_data),
      .stash            (stash),
      .write            (engine_write),
      .write_way        (engine_write_way),
      .write_bucket     (engine_write_bucket),
      .write_slot       (engine_write_slot),
      .write_entry      (engine_write_entry),
      .stash_write      (stash_write),
      .stash_slot       (stash_slot),
      .stash_entry      (stash_entry),
      .record_read_free (record_read_free),
      .record_read      (engine_record_read),
      .record_write     (engine_record_write),
      .record_addr      (engine_record_addr),
      .record_write_data(engine_record_data),
      .record_data      (record_data),
      .find_valid       (find_valid),
      .find_match       (find_match),
      .engine_idle      (engine_idle),
      .engine_moving    (engine_moving),
      .engine_victim    (engine_victim)
  );

  // two ways of four slot RAMs each, read together as one bucket a way
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    for (genvar slot = 0; slot < BUCKET_SLOTS; slot++) begin : g_slot
      logic                         write_enable;
      logic          [BUCKET_W-1:0] write_addr;
      stream_entry_t                write_data;

      always_comb begin
        write_enable = 1'b0;
        write_addr   = engine_write_bucket;
        write_data   = engine_write_entry;
        if (clearing) begin
          write_enable = 1'b1;
          write_addr   = clear_index[BUCKET_W-1:0];
          write_data   = '0;
        end else if (engine_write && engine_write_way == 1'(way) &&
                     engine_write_slot == SLOT_W'(slot)) begin
          write_enable = 1'b1;
        end
      end

      nt_ram_1r1w #(
          .DEPTH(BUCKETS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk            (clk),
          .write_enable   (write_enable),
          .write_addr     (write_addr),
          .write_data     (write_data),
          .write_all_tiles(clearing),
          .read_enable    (lookup_read || engine_read),
          .read_addr      (engine_read ? engine_bucket[way] : lookup_bucket[way]),
          .read_data      (bucket_data[way][slot])
      );
    end
  end

  // stash
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_valid <= '0;
    end else if (stash_write) begin
      stash_valid[stash_slot] <= stash_entry.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_write) begin
      stash_data[stash_slot] <= stash_entry;
    end
  end

  always_comb begin
    for (int slot = 0; slot < STASH_SLOTS; slot++) begin
      stash[slot] = stash_data[slot];
      stash[slot].valid = stash_valid[slot];
    end
  end

  // handle records; a handle is below the table size, so its top bits are zero in smaller builds
  logic unused_handle_bits;
  assign unused_handle_bits = ^{lookup_record_addr, engine_record_addr};

  assign record_read = lookup_record_read || engine_record_read;
  assign record_read_addr = engine_record_read ? engine_record_addr[CLEAR_W-1:0] :
      lookup_record_addr[CLEAR_W-1:0];
  assign record_write = clearing || engine_record_write;
  assign record_write_addr = clearing ? clear_index : engine_record_addr[CLEAR_W-1:0];
  assign record_write_data = clearing ? '0 : engine_record_data;

  nt_ram_1r1w #(
      .DEPTH(STREAM_TABLE_SIZE),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk            (clk),
      .write_enable   (record_write),
      .write_addr     (record_write_addr),
      .write_data     (record_write_data),
      .write_all_tiles(clearing),
      .read_enable    (record_read),
      .read_addr      (record_read_addr),
      .read_data      (record_data)
  );

endmodule
