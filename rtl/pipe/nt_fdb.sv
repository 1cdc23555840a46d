module nt_fdb
  import nt_pkg::*;
  import nt_classify_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // cycle 1
    input  logic                    in_valid,
    input  logic       [PORT_W-1:0] in_port,
    input  vid_t                    in_vid,
    input  mac_addr_t               in_da,
    input  mac_addr_t               in_sa,
    input  logic                    in_learn,
    // commands of other tables pass the MAC table by
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_op_t               in_op,
    /* verilator lint_on UNUSEDSIGNAL */
    // cycle 3
    input  logic                    vlan_drop,
    // cycle 10: the filter and gate verdict of the frame whose learn commits now
    input  logic                    commit_discard,
    // cycle 4
    output logic                    da_hit,
    output port_mask_t              da_mask,
    output logic                    rsp_valid,
    output tbl_rsp_t                rsp,
    output logic                    clear_done
);

  localparam int FDB_SET_BITS = $bits(fdb_set_t);

  // pending writes sit in cycles 4 to 12 of their slots; cycle 10 commits, cycle 11 writes the RAM
  localparam int WRITE_FIRST = 4;
  localparam int WRITE_COMMIT = 10;
  localparam int WRITE_LAST = 12;
  localparam int PENDING_SLOTS = WRITE_LAST - WRITE_FIRST + 1;

  typedef logic [FDB_WAYS-1:0] way_mask_t;
  typedef logic [FDB_WAY_W-1:0] way_t;

  typedef struct packed {
    logic        frame;
    maint_kind_e kind;
    logic        learn;
  } lookup_ctl_t;

  typedef struct packed {
    tbl_op_e           op;
    logic [15:0]       index;
    logic [PORT_W-1:0] port;
    fdb_set_index_t    da_set;
    fdb_set_index_t    sa_set;
    vid_t              key_vid;
    mac_addr_t         da;
    mac_addr_t         key_mac;
    port_mask_t        mask;
    logic              fixed;
    logic              hit;
    logic              port_filter;
    logic              last;
  } lookup_t;

  lookup_ctl_t    s1_ctl;
  lookup_ctl_t    s2_ctl;
  lookup_ctl_t    s3_ctl;
  lookup_t        s1;
  lookup_t        s2;
  lookup_t        s3;

  typedef struct packed {
    logic intent;
    logic maint;
    logic cancel;
    logic commit;
  } pending_t;

  // index 0 is cycle 4, index PENDING_SLOTS - 1 is cycle 12
  pending_t       [PENDING_SLOTS-1:0] pending;
  fdb_set_index_t [PENDING_SLOTS-1:0] pending_set;
  fdb_set_t       [PENDING_SLOTS-1:0] pending_data;
  logic                         commit_now;
  logic                         maint_write;

  logic           clearing;
  fdb_set_index_t clear_index;
  logic           ram_write;
  fdb_set_index_t ram_write_addr;
  fdb_set_t       ram_write_data;
  fdb_set_t       da_ram_data;
  fdb_set_t       sa_ram_data;

  fdb_set_t       da_set_data;
  fdb_set_t       sa_set_data;
  logic           hazard;
  way_mask_t      da_match;
  way_mask_t      sa_match;
  way_mask_t      free_ways;
  way_mask_t      free_way;
  fdb_set_t       new_set;
  logic           write_set;
  way_t           result_way;
  tbl_status_e    result_status;
  port_mask_t     own_mask;
  fdb_entry_t     learned;

  function automatic way_t encode(input way_mask_t bits);
    way_t way;
    way = '0;
    for (int bit_index = 0; bit_index < FDB_WAYS; bit_index++) begin
      if (bits[bit_index]) begin
        way = way | way_t'(bit_index);
      end
    end
    return way;
  endfunction

  function automatic way_mask_t key_match(input fdb_set_t set, input vid_t vid,
                                          input mac_addr_t mac);
    way_mask_t hits;
    for (int way = 0; way < FDB_WAYS; way++) begin
      hits[way] = set[way].valid && set[way].vid == vid && set[way].mac == mac;
    end
    return hits;
  endfunction

  // cycle 1: keys and set indices
  always_comb begin
    s1 = '0;
    s1_ctl = '0;
    s1_ctl.frame = in_valid;
    s1_ctl.kind = in_op.kind;
    s1.op = in_op.op;
    s1.index = in_op.index;
    s1.port = in_port;
    s1_ctl.learn = in_valid && in_learn;
    s1.da_set = fdb_hash(in_vid, in_da);
    s1.da = in_da;
    s1.mask = in_op.mask;
    s1.fixed = in_op.fixed;
    s1.hit = in_op.hit;
    s1.port_filter = in_op.port_filter;
    s1.last = in_op.last;
    if (in_op.kind == MAINT_NONE) begin
      s1.sa_set  = fdb_hash(in_vid, in_sa);
      s1.key_vid = in_vid;
      s1.key_mac = in_sa;
    end else begin
      s1.sa_set  = in_op.set;
      s1.key_vid = in_op.vid;
      s1.key_mac = in_op.mac;
    end
  end

  // cycles 2 and 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_ctl <= '0;
      s3_ctl <= '0;
    end else begin
      s2_ctl <= s1_ctl;
      s3_ctl <= s2_ctl;
    end
  end

  always_ff @(posedge clk) begin
    s2 <= s1;
    s3 <= s2;
  end

  // two copies, written together
  nt_ram_1r1w #(
      .DEPTH(FDB_SETS),
      .WIDTH(FDB_SET_BITS)
  ) u_da_copy (
      .clk            (clk),
      .write_enable   (ram_write),
      .write_addr     (ram_write_addr),
      .write_data     (ram_write_data),
      .write_all_tiles(clearing),
      .read_enable    (s2_ctl.frame),
      .read_addr      (s2.da_set),
      .read_data      (da_ram_data)
  );

  nt_ram_1r1w #(
      .DEPTH(FDB_SETS),
      .WIDTH(FDB_SET_BITS)
  ) u_sa_copy (
      .clk            (clk),
      .write_enable   (ram_write),
      .write_addr     (ram_write_addr),
      .write_data     (ram_write_data),
      .write_all_tiles(clearing),
      .read_enable    (s2_ctl.frame || s2_ctl.kind != MAINT_NONE),
      .read_addr      (s2.sa_set),
      .read_data      (sa_ram_data)
  );

  // cycle 3: the sets as the writes still in flight leave them
  // Slots of cycles 4 to 12 have not reached the read data. Commands, flushes and aging steps are
  // certain to write, so they are forwarded from cycle 4 on; a learn is forwarded only once
  // committed (cycles 11 and 12). The newest write wins.
  function automatic logic forwarded(input logic intent, input logic maint, input logic commit,
                                     input int position);
    return intent && (maint || (position >= WRITE_COMMIT + 1 - WRITE_FIRST && commit));
  endfunction

  always_comb begin
    da_set_data = da_ram_data;
    for (int position = PENDING_SLOTS - 1; position >= 0; position--) begin
      if (forwarded(pending[position].intent, pending[position].maint, pending[position].commit,
                    position) && pending_set[position] == s3.da_set) begin
        da_set_data = pending_data[position];
      end
    end

    sa_set_data = sa_ram_data;
    hazard = 1'b0;
    for (int position = PENDING_SLOTS - 1; position >= 0; position--) begin
      if (forwarded(pending[position].intent, pending[position].maint, pending[position].commit,
                    position) && pending_set[position] == s3.sa_set) begin
        sa_set_data = pending_data[position];
      end
      if (pending[position].intent && pending_set[position] == s3.sa_set) begin
        hazard = 1'b1;
      end
    end
  end

  assign da_match = key_match(da_set_data, s3.key_vid, s3.da);
  assign sa_match = key_match(sa_set_data, s3.key_vid, s3.key_mac);

  always_comb begin
    for (int way = 0; way < FDB_WAYS; way++) begin
      free_ways[way] = !sa_set_data[way].valid;
    end
  end

  assign free_way = lowest_one(free_ways);
  assign own_mask = port_mask_t'(1) << s3.port;

  // cycle 3: learning, commands, flush and aging
  always_comb begin
    new_set = sa_set_data;
    write_set = 1'b0;
    result_way = encode(sa_match);
    result_status = TBL_OK;
    learned = '{
        valid: 1'b1,
        fixed: 1'b0,
        hit: 1'b1,
        mask: own_mask,
        vid: s3.key_vid,
        mac: s3.key_mac
    };

    // a learn is skipped while the set has a write pending, so one key is never held twice
    if (s3_ctl.frame) begin
      if (s3_ctl.learn && !vlan_drop && !hazard) begin
        if (|sa_match) begin
          if (!sa_set_data[result_way].fixed &&
              (sa_set_data[result_way].mask != own_mask || !sa_set_data[result_way].hit)) begin
            new_set[result_way].mask = own_mask;
            new_set[result_way].hit = 1'b1;
            write_set = 1'b1;
          end
        end else if (|free_way) begin
          new_set[encode(free_way)] = learned;
          write_set = 1'b1;
        end
      end
    end

    case (s3_ctl.kind)
      MAINT_FDB_CMD: begin
        case (s3.op)
          TBL_OP_READ: begin
            result_way = s3.index[FDB_WAY_W-1:0];
          end
          TBL_OP_ADD: begin
            if (|sa_match) begin
              new_set[result_way].mask = s3.mask;
              new_set[result_way].fixed = s3.fixed;
              new_set[result_way].hit = s3.hit;
              write_set = 1'b1;
            end else if (|free_way) begin
              result_way = encode(free_way);
              new_set[result_way] = '{
                  valid: 1'b1,
                  fixed: s3.fixed,
                  hit: s3.hit,
                  mask: s3.mask,
                  vid: s3.key_vid,
                  mac: s3.key_mac
              };
              write_set = 1'b1;
            end else begin
              result_status = TBL_FULL;
            end
          end
          TBL_OP_DELETE: begin
            if (|sa_match) begin
              new_set[result_way].valid = 1'b0;
              write_set = 1'b1;
            end else begin
              result_status = TBL_NOT_FOUND;
            end
          end
          default: begin
            if (!(|sa_match)) begin
              result_status = TBL_NOT_FOUND;
            end
          end
        endcase
      end
      MAINT_FLUSH: begin
        for (int way = 0; way < FDB_WAYS; way++) begin
          if (sa_set_data[way].valid && !sa_set_data[way].fixed &&
              (!s3.port_filter ||
               sa_set_data[way].mask == port_mask_t'(1) << s3.index[PORT_W-1:0])) begin
            new_set[way].valid = 1'b0;
            write_set = 1'b1;
          end
        end
      end
      MAINT_AGE: begin
        for (int way = 0; way < FDB_WAYS; way++) begin
          if (sa_set_data[way].valid && !sa_set_data[way].fixed) begin
            new_set[way].hit = 1'b0;
            new_set[way].valid = sa_set_data[way].hit;
            write_set = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  // cycles 4 to 12: pending writes
  // A command, flush or aging write cancels the learns still pending on its set, so the learn
  // cannot write back a set read before the command.
  assign maint_write = write_set && !s3_ctl.frame;
  assign commit_now = pending[WRITE_COMMIT-WRITE_FIRST].intent &&
      (pending[WRITE_COMMIT-WRITE_FIRST].maint ||
       (!commit_discard && !pending[WRITE_COMMIT-WRITE_FIRST].cancel &&
        !(maint_write && pending_set[WRITE_COMMIT-WRITE_FIRST] == s3.sa_set)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      rsp_valid <= 1'b0;
    end else begin
      pending[0].intent <= write_set;
      pending[0].maint <= !s3_ctl.frame;
      pending[0].cancel <= 1'b0;
      pending[0].commit <= 1'b0;
      for (int position = 1; position < PENDING_SLOTS; position++) begin
        pending[position].intent <= pending[position-1].intent;
        pending[position].maint <= pending[position-1].maint;
        pending[position].cancel <= pending[position-1].cancel ||
            (maint_write && pending_set[position-1] == s3.sa_set);
        pending[position].commit <= pending[position-1].commit;
      end
      pending[WRITE_COMMIT-WRITE_FIRST+1].commit <= commit_now;
      rsp_valid <= s3_ctl.kind == MAINT_FDB_CMD || (s3_ctl.kind == MAINT_FLUSH && s3.last);
    end
  end

  always_ff @(posedge clk) begin
    pending_set[0] <= s3.sa_set;
    pending_data[0] <= new_set;
    for (int position = 1; position < PENDING_SLOTS; position++) begin
      pending_set[position] <= pending_set[position-1];
      pending_data[position] <= pending_data[position-1];
    end
  end

  // cycle 4: destination result and command answer
  always_ff @(posedge clk) begin
    da_hit  <= |da_match;
    da_mask <= '0;
    for (int way = 0; way < FDB_WAYS; way++) begin
      if (da_match[way]) begin
        da_mask <= da_set_data[way].mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    fdb_entry_t result;
    result = new_set[result_way];
    if (s3_ctl.kind == MAINT_FDB_CMD && s3.op == TBL_OP_LOOKUP) begin
      result = sa_set_data[result_way];
    end
    rsp.status <= result_status;
    rsp.index  <= '0;
    rsp.data   <= '0;
    if (s3_ctl.kind == MAINT_FDB_CMD && result_status == TBL_OK) begin
      rsp.index <= 16'({s3.sa_set, result_way});
      if (s3.op != TBL_OP_DELETE) begin
        rsp.data[0] <= result.mac[31:0];
        rsp.data[1] <= {4'b0, result.vid, result.mac[47:32]};
        rsp.data[2] <= {13'b0, result.hit, result.valid, result.fixed, 7'b0, result.mask};
      end
    end
  end

  // clear the valid bits after reset, one row of every tile a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == fdb_set_index_t'(RAM_TILE_DEPTH - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign clear_done = !clearing;
  // cycle 11: the committed write
  assign ram_write = clearing || pending[WRITE_COMMIT-WRITE_FIRST+1].commit;
  assign ram_write_addr = clearing ? clear_index : pending_set[WRITE_COMMIT-WRITE_FIRST+1];
  assign ram_write_data = clearing ? '0 : pending_data[WRITE_COMMIT-WRITE_FIRST+1];

endmodule
