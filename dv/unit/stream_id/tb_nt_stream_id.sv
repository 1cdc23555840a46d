module tb_nt_stream_id #(
    parameter int STREAM_TABLE_SIZE = 4096
);

  import nt_pkg::*;
  import nt_classify_pkg::*;

  localparam int S = STREAM_TABLE_SIZE;
  localparam int STASH = 16;
  localparam int WATCHDOG_CYCLES = 12_000_000;
  localparam int FILL_TARGET_PERCENT = 90;
  localparam int RECORDS_WRITTEN = 256;
  localparam int HOT_KEYS = 8;
  localparam int RESULT_DELAY = 7;
  localparam int CHURN_PERCENT = 85;
  localparam int CHURN_ROUNDS = 4;
  localparam int SOURCES = 9;
  localparam int HISTORY = 16;
  // command time bounds of the interface reference, counted from the starting slot
  localparam int PLAIN_BOUND = 9;
  localparam int VICTIM_BOUND = 32;
  localparam int KICK_BOUND = 176;

  localparam logic [11:0] REG_PORT_CFG = 12'h000;
  localparam logic [11:0] REG_KEY_CTRL = 12'h040;
  localparam logic [11:0] REG_KEY_PORTS = 12'h044;
  localparam logic [11:0] REG_KEY_HANDLE = 12'h048;
  localparam logic [11:0] REG_TABLE_STATUS = 12'h04C;

  // a key is the 320-bit vector K9..K0 of the interface reference
  typedef bit [319:0] key_t;
  typedef logic [TBL_DATA_WORDS-1:0][31:0] words_t;

  typedef struct {
    key_t key;
    bit   loose;
    int   old_handle;
    int   cycle;
    bit   miss_port;
  } lookup_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  ingress_req_t in_req;
  maint_op_t op;
  logic maint_slot;
  vid_t in_vid;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic out_hit;
  stream_result_t out_result;
  logic irq_table;
  logic clear_done;

  nt_reg_bus_if bus ();
  nt_stream_id_bind stream_id_binds ();
  nt_reg_bus_bind reg_bus_binds ();

  nt_stream_id #(
      .NUM_PORTS        (8),
      .STREAM_TABLE_SIZE(S)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .bus       (bus),
      .in_valid  (in_valid),
      .in_req    (in_req),
      .op        (op),
      .maint_slot(maint_slot),
      .in_vid    (in_vid),
      .rsp_valid (rsp_valid),
      .rsp       (rsp),
      .out_hit   (out_hit),
      .out_result(out_result),
      .irq_table (irq_table),
      .clear_done(clear_done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned errors;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // reference: keys held, their handles, handle records
  int ref_handle[key_t];
  key_t ref_keys[$];
  words_t ref_record[int];

  // key fields
  function automatic int key_kind(input key_t key);
    return int'(key[289:288]);
  endfunction

  function automatic key_t mac_key(input int kind, input mac_addr_t mac, input vid_t vid);
    key_t key;
    key = '0;
    key[47:0] = mac;
    key[59:48] = vid;
    key[289:288] = 2'(kind);
    return key;
  endfunction

  function automatic key_t ip_key(input bit ipv6, input logic [127:0] src, input logic [127:0] dst,
                                  input logic [5:0] dscp, input logic [7:0] proto,
                                  input logic [15:0] sport, input logic [15:0] dport);
    key_t key;
    key = '0;
    key[127:0] = ipv6 ? src : {96'h0, src[31:0]};
    key[255:128] = ipv6 ? dst : {96'h0, dst[31:0]};
    key[271:256] = dport;
    key[287:272] = sport;
    key[289:288] = 2'd3;
    key[290] = ipv6;
    key[301:296] = dscp;
    key[311:304] = proto;
    return key;
  endfunction

  function automatic logic [127:0] random128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic key_t random_key();
    int choice;
    bit with_ports;
    choice = $urandom_range(0, 3);
    with_ports = $urandom_range(0, 1) == 1;
    case (choice)
      0: return mac_key(1, {$urandom(), 16'($urandom())}, vid_t'($urandom_range(1, 4094)));
      1: return mac_key(2, {$urandom(), 16'($urandom())}, vid_t'($urandom_range(1, 4094)));
      default:
      return ip_key(
          choice == 3,
          random128(),
          random128(),
          6'($urandom()),
          8'($urandom()),
          with_ports ? 16'($urandom()) : 16'h0,
          with_ports ? 16'($urandom()) : 16'h0
      );
    endcase
  endfunction

  function automatic words_t random_record();
    words_t data;
    data = '0;
    data[0][9:0] = 10'($urandom());
    data[1][8:0] = 9'($urandom());
    data[1][31] = 1'($urandom());
    data[2][8:0] = 9'($urandom());
    data[2][31] = 1'($urandom());
    data[3][8:0] = 9'($urandom());
    data[3][31] = 1'($urandom());
    data[4][8:0] = 9'($urandom());
    data[4][24:16] = 9'($urandom());
    data[5][8:0] = 9'($urandom());
    return data;
  endfunction

  function automatic stream_result_t expected_result(input int handle);
    stream_result_t result;
    words_t data;
    data = ref_record.exists(handle) ? ref_record[handle] : '0;
    result.handle = STREAM_W'(handle);
    result.filter = data[0][9:0];
    result.seqgen = data[1][8:0];
    result.seqgen_valid = data[1][31];
    result.indiv = data[2][8:0];
    result.indiv_valid = data[2][31];
    result.recovery = data[3][8:0];
    result.recovery_valid = data[3][31];
    result.rtag_insert = data[4][8:0];
    result.rtag_strip = data[4][24:16];
    result.split = data[5][8:0];
    return result;
  endfunction

  // Port 0: null, IP with ports. Port 1: source MAC, no IP. Port 2: null, IP without ports.
  // Port 3: nothing. Host: source MAC, IP with ports.
  function automatic ingress_req_t frame_for(input key_t key, input bit miss_port,
                                             output vid_t vid);
    ingress_req_t req;
    req = '0;
    vid = vid_t'($urandom());
    req.parse.da = {$urandom(), 16'($urandom())};
    req.parse.sa = {$urandom(), 16'($urandom())};
    req.parse.l4_sport = 16'($urandom());
    req.parse.l4_dport = 16'($urandom());
    req.parse.udp = 1'($urandom());
    case (key_kind(
        key
    ))
      1: begin
        req.port = $urandom_range(0, 1) == 1 ? 4'd0 : 4'd2;
        req.parse.da = key[47:0];
        vid = key[59:48];
      end
      2: begin
        req.port = $urandom_range(0, 1) == 1 ? 4'd1 : 4'd8;
        req.parse.sa = key[47:0];
        vid = key[59:48];
        if (req.port == 4'd1 && $urandom_range(0, 1) == 1) begin
          req.parse.ipv4   = 1'b1;
          req.parse.ip_src = {96'h0, $urandom()};
        end
      end
      default: begin
        req.parse.ipv6 = key[290];
        req.parse.ipv4 = !key[290];
        req.parse.ip_src = key[127:0];
        req.parse.ip_dst = key[255:128];
        req.parse.dscp = key[301:296];
        req.parse.ip_proto = key[311:304];
        if (key[287:256] != '0) begin
          req.port = $urandom_range(0, 1) == 1 ? 4'd0 : 4'd8;
          req.parse.udp = 1'b1;
          req.parse.l4_dport = key[271:256];
          req.parse.l4_sport = key[287:272];
        end else if ($urandom_range(0, 1) == 1) begin
          req.port = 4'd2;
        end else begin
          req.port = 4'd0;
          req.parse.udp = 1'b0;
        end
      end
    endcase
    if (miss_port) begin
      req.port = 4'd3;
    end
    return req;
  endfunction

  // A request is allowed when every k + 2 consecutive requests of its source, it included, span
  // at least 10k cycles. Sources go quiet together now and then, so that their requests come
  // back in bursts and the maintenance slots come in runs, which wastes the most of them.
  function automatic bit request_allowed(input int source, input int now);
    int count;
    count = request_history[source].size();
    if (source == SOURCES - 1 && count != 0 && now - request_history[source][count-1] < 10) begin
      return 1'b0;
    end
    for (int k = 1; k <= count; k++) begin
      if (now - request_history[source][count-k] < 10 * (k - 1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic make_requests();
    if (pause_left > 0) begin
      pause_left--;
      return;
    end
    if ($urandom_range(0, 999) == 0) begin
      pause_left = 10 * $urandom_range(1, 30);
      return;
    end
    for (int source = 0; source < SOURCES; source++) begin
      repeat (2) begin
        if (request_allowed(source, cycle)) begin
          request_history[source].push_back(cycle);
          if (request_history[source].size() > HISTORY) void'(request_history[source].pop_front());
          pending_requests++;
        end
      end
    end
  endtask

  task automatic check_answer_time();
    int elapsed;
    int bound;
    elapsed = cycle - start_cycle;
    bound   = (victims == 0) ? PLAIN_BOUND : VICTIM_BOUND * victims + KICK_BOUND;
    if (elapsed > longest_wait && victims == 0) longest_wait = elapsed;
    if (victims != 0) begin
      kick_commands++;
      if (elapsed > longest_kick) longest_kick = elapsed;
    end
    if (elapsed > bound) begin
      fail($sformatf(
           "command answered %0d cycles after its slot, %0d victims, bound %0d",
           elapsed,
           victims,
           bound
           ));
    end
  endtask

  // slot driver: frames, maintenance slots, commands
  int pick_percent;
  bit lookups_on;
  bit pick_during_moves;
  key_t hot[HOT_KEYS];
  int hot_count;
  int hot_next;
  bit cmd_pending;
  bit cmd_busy;
  maint_op_t cmd_op;
  key_t cmd_key;
  bit cmd_key_active;
  bit rsp_seen;
  tbl_rsp_t rsp_last;
  int irq_count;
  lookup_t in_flight[$];
  vid_t next_vid;
  int lookups_checked;
  int hot_lookups;
  int moves_during_picks;

  // full frame load: eight ports and the host at the most their arrival rule allows
  bit arrival_load;
  int pending_requests;
  int request_history[SOURCES][$];
  int pause_left;
  int start_cycle;
  int victims;
  int longest_wait;
  int longest_kick;
  int kick_commands;
  int returns;

  function automatic bit engine_moving();
    return dut.engine_moving;
  endfunction

  task automatic check_result(input lookup_t lookup);
    bit expect_hit;
    stream_result_t wanted;
    expect_hit = !lookup.miss_port && ref_handle.exists(lookup.key);
    lookups_checked++;
    if (lookup.loose) begin
      if (out_hit && !(ref_handle.exists(
              lookup.key
          ) && out_result == expected_result(
              ref_handle[lookup.key]
          )) && !(lookup.old_handle >= 0 && out_result == expected_result(
              lookup.old_handle
          ))) begin
        fail($sformatf(
             "lookup of the command key picked in cycle %0d: handle %0d is neither",
             lookup.cycle,
             out_result.handle
             ));
      end
      return;
    end
    if (out_hit != expect_hit) begin
      fail($sformatf(
           "lookup picked in cycle %0d kind %0d: hit %0b, expected %0b",
           lookup.cycle,
           key_kind(
               lookup.key
           ),
           out_hit,
           expect_hit
           ));
    end else if (expect_hit) begin
      wanted = expected_result(ref_handle[lookup.key]);
      if (out_result != wanted) begin
        fail($sformatf(
             "lookup picked in cycle %0d: handle %0d, expected %0d",
             lookup.cycle,
             out_result.handle,
             wanted.handle
             ));
      end
    end else if (out_result != '0) begin
      fail("a miss carries a non-zero result");
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_req <= '0;
      op <= '0;
      maint_slot <= 1'b1;
      in_vid <= '0;
      cycle <= 0;
    end else begin
      lookup_t lookup;
      bit pick;
      cycle <= cycle + 1;
      in_vid <= next_vid;
      rsp_seen <= 1'b0;

      // results of the frame picked seven cycles ago
      if (in_flight.size() != 0 && in_flight[0].cycle + RESULT_DELAY == cycle) begin
        check_result(in_flight.pop_front());
      end else if (out_hit) begin
        fail("a hit without a frame");
      end

      if (rsp_valid) begin
        check_answer_time();
        if (!cmd_busy) fail("answer without a command");
        cmd_busy = 1'b0;
        rsp_seen <= 1'b1;
        rsp_last <= rsp;
      end
      if (irq_table) irq_count++;

      // victims of the engine's kick path become hot keys
      if (dut.u_engine.state.name() == "ENG_VICTIM_HASH") begin
        hot[hot_next] = key_t'(nt_stream_id_pkg::key_vector(dut.u_engine.u_path.victim_key));
        hot_next = (hot_next + 1) % HOT_KEYS;
        if (hot_count < HOT_KEYS) hot_count++;
      end

      if (dut.u_engine.state.name() == "ENG_STEP_DATA") victims++;
      if (dut.u_engine.state.name() == "ENG_RETURN_HOLD") begin
        hot[hot_next] =
            key_t'(nt_stream_id_pkg::key_vector(dut.u_engine.stash[dut.u_engine.return_slot].key));
        hot_next = (hot_next + 1) % HOT_KEYS;
        if (hot_count < HOT_KEYS) hot_count++;
        returns++;
      end

      if (arrival_load) begin
        make_requests();
        pick = pending_requests != 0;
        if (pick) pending_requests--;
        pick = pick && lookups_on && clear_done && ref_keys.size() != 0;
      end else begin
        pick = lookups_on && clear_done && ref_keys.size() != 0 &&
            ($urandom_range(0, 99) < pick_percent || (pick_during_moves && engine_moving()));
      end
      if (pick && engine_moving()) moves_during_picks++;
      if (pick) begin
        lookup.cycle = cycle;
        lookup.miss_port = $urandom_range(0, 19) == 0;
        lookup.loose = 1'b0;
        case ($urandom_range(
            0, 9
        ))
          0, 1: lookup.key = random_key();
          2, 3, 4, 5: begin
            if (hot_count != 0) begin
              lookup.key = hot[3'($urandom_range(0, hot_count-1))];
              hot_lookups++;
            end else begin
              lookup.key = ref_keys[$urandom_range(0, ref_keys.size()-1)];
            end
          end
          default: lookup.key = ref_keys[$urandom_range(0, ref_keys.size()-1)];
        endcase
        if (cmd_key_active && lookup.key == cmd_key) begin
          lookup.loose = 1'b1;
        end
        lookup.old_handle = ref_handle.exists(lookup.key) ? ref_handle[lookup.key] : -1;
        in_req <= frame_for(lookup.key, lookup.miss_port, next_vid);
        in_flight.push_back(lookup);
      end
      in_valid <= pick;
      maint_slot <= !pick;
      op <= '0;
      if (!pick && cmd_pending && !cmd_busy && clear_done) begin
        op <= cmd_op;
        cmd_pending = 1'b0;
        cmd_busy = 1'b1;
        start_cycle = cycle;
        victims = 0;
      end
    end
  end

  // register bus host
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    @(negedge clk);
    bus.wr_valid <= 1'b1;
    bus.wr_addr  <= addr;
    bus.wr_data  <= data;
    bus.wr_strb  <= 4'hF;
    @(negedge clk);
    bus.wr_valid <= 1'b0;
    while (!bus.wr_ack) @(negedge clk);
    if (bus.wr_err != expect_err) fail($sformatf("write of 0x%03x: error %0b", addr, bus.wr_err));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    @(negedge clk);
    bus.rd_valid <= 1'b1;
    bus.rd_addr  <= addr;
    @(negedge clk);
    bus.rd_valid <= 1'b0;
    while (!bus.rd_ack) @(negedge clk);
    if (bus.rd_err != expect_err) fail($sformatf("read of 0x%03x: error %0b", addr, bus.rd_err));
    data = bus.rd_data;
  endtask

  // one table command, started in a maintenance slot, answered once
  task automatic command(input tbl_op_e kind, input logic [15:0] index, input words_t data,
                         output tbl_rsp_t answer);
    maint_op_t next;
    int wait_cycles;
    next = '0;
    next.kind = MAINT_UNIT_CMD;
    next.table_id = TBL_STREAM;
    next.op = kind;
    next.index = index;
    next.data = data;
    @(negedge clk);
    cmd_op = next;
    cmd_pending = 1'b1;
    wait_cycles = 0;
    while (!rsp_seen) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 4000) $fatal(1, "no answer to a table command");
    end
    answer = rsp_last;
    @(negedge clk);
    if (rsp_seen) fail("a second answer to one command");
  endtask

  task automatic key_command(input tbl_op_e kind, input key_t key, input int handle,
                             output tbl_rsp_t answer);
    reg_write(REG_KEY_CTRL, key[319:288]);
    reg_write(REG_KEY_PORTS, key[287:256]);
    reg_write(REG_KEY_HANDLE, 32'(handle));
    cmd_key = key;
    cmd_key_active = 1'b1;
    command(kind, '0, words_t'(key[255:0]), answer);
    if (kind == TBL_OP_LOOKUP) cmd_key_active = 1'b0;
  endtask

  // reference updates follow the answers
  task automatic add(input key_t key, input int handle, output tbl_rsp_t answer);
    key_command(TBL_OP_ADD, key, handle, answer);
    if (answer.status == TBL_OK) begin
      if (!ref_handle.exists(key)) ref_keys.push_back(key);
      ref_handle[key] = handle;
    end
    cmd_key_active = 1'b0;
  endtask

  task automatic remove(input key_t key, output tbl_rsp_t answer);
    key_command(TBL_OP_DELETE, key, 0, answer);
    if (answer.status == TBL_OK) begin
      ref_handle.delete(key);
      foreach (ref_keys[index]) begin
        if (ref_keys[index] == key) begin
          ref_keys.delete(index);
          break;
        end
      end
    end
    cmd_key_active = 1'b0;
  endtask

  // an entry as read: key words, key registers and handle
  task automatic read_entry(input int index, output key_t key, output int handle, output bit valid);
    tbl_rsp_t answer;
    logic [31:0] value;
    command(TBL_OP_READ, 16'(index), '0, answer);
    if (answer.status != TBL_OK)
      fail($sformatf("read of entry %0d: status %0d", index, answer.status));
    key[255:0] = answer.data;
    reg_read(REG_KEY_PORTS, value);
    key[287:256] = value;
    reg_read(REG_KEY_CTRL, value);
    key[319:288] = value;
    reg_read(REG_KEY_HANDLE, value);
    handle = int'(value[12:0]);
    valid  = value[31];
  endtask

  key_t snap_key[S+STASH];
  int snap_handle[S+STASH];
  bit snap_valid[S+STASH];

  // every slot read back: each held key exactly once, nothing else
  task automatic snapshot(input bit compare);
    int seen[key_t];
    int held;
    key_t key;
    int handle;
    bit valid;
    held = 0;
    for (int index = 0; index < S + STASH; index++) begin
      read_entry(index, key, handle, valid);
      if (compare && (valid != snap_valid[index] || (valid && (key != snap_key[index] ||
                                                               handle != snap_handle[index]))))
      begin
        fail($sformatf("entry %0d changed by a command that reported the table full", index));
      end
      snap_key[index] = key;
      snap_handle[index] = handle;
      snap_valid[index] = valid;
      if (valid) begin
        held++;
        if (seen.exists(key)) fail($sformatf("entries %0d and %0d hold one key", seen[key], index));
        seen[key] = index;
        if (!ref_handle.exists(key)) fail($sformatf("entry %0d holds a key never added", index));
        else if (ref_handle[key] != handle) fail($sformatf("entry %0d: wrong handle", index));
      end
    end
    if (held != ref_keys.size())
      fail($sformatf("%0d entries held, %0d keys added", held, ref_keys.size()));
  endtask

  task automatic check_count();
    logic [31:0] value;
    reg_read(REG_TABLE_STATUS, value);
    if (int'(value[13:0]) != ref_keys.size()) begin
      fail($sformatf("TABLE_STATUS shows %0d entries, %0d held", value[13:0], ref_keys.size()));
    end
  endtask

  task automatic test_registers();
    logic [31:0] value;

    // reset values, before any write
    for (int port = 0; port < 9; port++) begin
      reg_read(REG_PORT_CFG + 12'(4 * port), value);
      if (value != 0) fail($sformatf("port %0d configuration resets to 0x%08x", port, value));
    end
    reg_read(REG_KEY_CTRL, value);
    if (value != 0) fail($sformatf("ID_KEY_CTRL resets to 0x%08x", value));
    reg_read(REG_KEY_PORTS, value);
    if (value != 0) fail($sformatf("ID_KEY_PORTS resets to 0x%08x", value));
    reg_read(REG_KEY_HANDLE, value);
    if (value != 0) fail($sformatf("ID_KEY_HANDLE resets to 0x%08x", value));
    reg_read(REG_TABLE_STATUS, value);
    if (value != 0) fail($sformatf("ID_TABLE_STATUS resets to 0x%08x", value));

    for (int port = 0; port < 9; port++) begin
      reg_write(REG_PORT_CFG + 12'(4 * port), 32'hFFFF_FFFF);
      reg_read(REG_PORT_CFG + 12'(4 * port), value);
      if (value != 32'h33) fail($sformatf("port %0d configuration reads 0x%08x", port, value));
    end
    reg_write(REG_KEY_CTRL, 32'hFFFF_FFFF);
    reg_read(REG_KEY_CTRL, value);
    if (value != 32'h00FF_3F07) fail($sformatf("ID_KEY_CTRL reads 0x%08x", value));
    reg_write(REG_KEY_HANDLE, 32'hFFFF_FFFF);
    reg_read(REG_KEY_HANDLE, value);
    if (value != 32'h0000_1FFF) fail($sformatf("ID_KEY_HANDLE reads 0x%08x", value));
    reg_write(12'h024, 32'h1, 1'b1);
    reg_read(12'h050, value, 1'b1);
    reg_read(12'hFFC, value, 1'b1);
    reg_write(REG_TABLE_STATUS, 32'hFFFF_FFFF);
    reg_read(REG_TABLE_STATUS, value);
    if (value != 0) fail("ID_TABLE_STATUS is not read-only");
    reg_write(REG_PORT_CFG + 12'h0, 32'h31);
    reg_write(REG_PORT_CFG + 12'h4, 32'h02);
    reg_write(REG_PORT_CFG + 12'h8, 32'h11);
    reg_write(REG_PORT_CFG + 12'hC, 32'h00);
    reg_write(REG_PORT_CFG + 12'h20, 32'h32);
  endtask

  task automatic test_records();
    tbl_rsp_t answer;
    words_t   data;
    for (int handle = 0; handle < RECORDS_WRITTEN; handle++) begin
      data = random_record();
      command(TBL_OP_WRITE, 16'h8000 + 16'(handle), data | words_t'({8{32'h4000_FC00}}), answer);
      if (answer.status != TBL_OK) fail("record write refused");
      ref_record[handle] = data;
    end
    for (int probe = 0; probe < 32; probe++) begin
      int handle;
      handle = (probe < 16) ? $urandom_range(0, RECORDS_WRITTEN - 1) : $urandom_range(0, S - 1);
      command(TBL_OP_READ, 16'h8000 + 16'(handle), '0, answer);
      data = ref_record.exists(handle) ? ref_record[handle] : '0;
      if (answer.status != TBL_OK || answer.data != data) begin
        fail($sformatf("record %0d reads back wrong", handle));
      end
    end
  endtask

  // record reads while lookups hold the record read port
  task automatic test_record_reads_under_load();
    tbl_rsp_t answer;
    words_t   data;
    for (int probe = 0; probe < 32; probe++) begin
      int handle;
      handle = $urandom_range(0, RECORDS_WRITTEN - 1);
      command(TBL_OP_READ, 16'h8000 + 16'(handle), '0, answer);
      data = ref_record.exists(handle) ? ref_record[handle] : '0;
      if (answer.status != TBL_OK || answer.data != data) begin
        fail($sformatf("record %0d reads back wrong under lookups", handle));
      end
    end
  endtask

  task automatic test_arguments();
    tbl_rsp_t answer;
    key_t key;
    command(TBL_OP_READ, 16'(S + STASH), '0, answer);
    if (answer.status != TBL_BAD_ARG) fail("read past the stash accepted");
    command(TBL_OP_READ, 16'h8000 + 16'(S), '0, answer);
    if (answer.status != TBL_BAD_ARG) fail("read of a record past the table accepted");
    command(TBL_OP_WRITE, 16'h0001, '0, answer);
    if (answer.status != TBL_BAD_ARG) fail("write of an entry accepted");
    command(TBL_OP_FLUSH, 16'h0, '0, answer);
    if (answer.status != TBL_BAD_ARG) fail("flush accepted");
    key = random_key();
    key[289:288] = 2'd0;
    key_command(TBL_OP_ADD, key, 1, answer);
    if (answer.status != TBL_BAD_ARG) fail("add of type 0 accepted");
    key = random_key();
    if (S < 8192) begin
      key_command(TBL_OP_ADD, key, S, answer);
      if (answer.status != TBL_BAD_ARG) fail("add of a handle past the table accepted");
    end
    key_command(TBL_OP_LOOKUP, key, 0, answer);
    if (answer.status != TBL_NOT_FOUND) fail("lookup of an absent key found it");
    key_command(TBL_OP_DELETE, key, 0, answer);
    if (answer.status != TBL_NOT_FOUND) fail("delete of an absent key found it");
  endtask

  // each type added, found by frames and commands, updated, deleted
  task automatic test_basic();
    tbl_rsp_t answer;
    key_t keys[$];
    key_t key;
    int handle;
    bit valid;
    logic [31:0] value;
    keys.push_back(mac_key(1, 48'h0102_0304_0506, 12'd100));
    keys.push_back(mac_key(2, 48'h0A0B_0C0D_0E0F, 12'd200));
    keys.push_back(ip_key(1'b0, 128'hC0A8_0001, 128'hC0A8_0002, 6'd46, 8'd17, 16'd1000, 16'd2000));
    keys.push_back(ip_key(1'b1, random128(), random128(), 6'd0, 8'd17, 16'd0, 16'd0));
    keys.push_back(ip_key(1'b1, random128(), random128(), 6'd34, 8'd6, 16'd0, 16'd0));
    foreach (keys[index]) begin
      add(keys[index], index + 1, answer);
      if (answer.status != TBL_OK) fail("add refused in an empty table");
      read_entry(int'(answer.index), key, handle, valid);
      if (!valid || key != keys[index] || handle != index + 1) begin
        fail($sformatf("entry %0d does not read back as added", answer.index));
      end
    end
    repeat (400) @(negedge clk);
    foreach (keys[index]) begin
      key_command(TBL_OP_LOOKUP, keys[index], 0, answer);
      if (answer.status != TBL_OK || answer.data != words_t'(keys[index][255:0])) begin
        fail("lookup command misses an added key");
      end
      reg_read(REG_KEY_HANDLE, value);
      if (value != (32'h8000_0000 | 32'(index + 1))) fail("lookup loads a wrong handle");
      add(keys[index], index + 20, answer);
      if (answer.status != TBL_OK) fail("update refused");
    end
    check_count();
    repeat (400) @(negedge clk);
    foreach (keys[index]) begin
      if (index % 2 == 0) begin
        remove(keys[index], answer);
        if (answer.status != TBL_OK) fail("delete of a held key refused");
      end
    end
    repeat (400) @(negedge clk);
    check_count();
  endtask

  // random keys until the first full answer
  int fill_count;
  task automatic test_fill();
    tbl_rsp_t answer;
    key_t key;
    int irq_before;
    forever begin
      key = random_key();
      if (ref_handle.exists(key)) continue;
      irq_before = irq_count;
      add(key, $urandom_range(0, S - 1), answer);
      repeat (2) @(negedge clk);
      if (answer.status == TBL_FULL) break;
      if (answer.status != TBL_OK) fail($sformatf("add status %0d", answer.status));
      if (answer.index >= 16'(S) && irq_count == irq_before) fail("stash insert without interrupt");
      if (answer.index < 16'(S) && irq_count != irq_before) fail("interrupt without stash insert");
    end
    if (irq_count == irq_before) fail("full table without interrupt");
    fill_count = ref_keys.size();
    $display("fill: %0d of %0d entries (%0d.%0d%%) before the first full answer", fill_count, S,
             fill_count * 100 / S, (fill_count * 1000 / S) % 10);
    if (fill_count * 100 < FILL_TARGET_PERCENT * S) begin
      fail($sformatf("table filled to %0d entries, below %0d%%", fill_count, FILL_TARGET_PERCENT));
    end
    check_count();
  endtask

  // a full answer changes nothing; adds go on until most answers are full, so few snapshots are
  // taken between full answers
  task automatic test_full_unchanged();
    tbl_rsp_t answer;
    int fulls;
    int streak;
    int attempts;
    streak   = 0;
    attempts = 0;
    while (streak < 4 && attempts < S) begin
      add(random_key(), 1, answer);
      attempts++;
      streak = (answer.status == TBL_FULL) ? streak + 1 : 0;
    end
    lookups_on = 1'b0;
    snapshot(1'b0);
    fulls = 0;
    attempts = 0;
    while (fulls < 2 && attempts < 8) begin
      attempts++;
      add(random_key(), 1, answer);
      if (answer.status == TBL_FULL) begin
        fulls++;
        snapshot(1'b1);
      end else begin
        snapshot(1'b0);
      end
    end
    if (fulls == 0) fail("no full answer to check");
    $display("full: %0d full answers left every entry as it was, %0d entries held", fulls,
             ref_keys.size());
    lookups_on = 1'b1;
  endtask

  // room by deletes, then inserts with a frame in every cycle while entries move
  task automatic test_moves_under_load();
    tbl_rsp_t answer;
    key_t key;
    for (int count = 0; count < S / 16; count++) begin
      remove(ref_keys[$urandom_range(0, ref_keys.size()-1)], answer);
    end
    pick_percent = 85;
    pick_during_moves = 1'b1;
    for (int count = 0; count < S / 16; count++) begin
      key = random_key();
      add(key, $urandom_range(0, S - 1), answer);
    end
    repeat (20) @(negedge clk);
    pick_during_moves = 1'b0;
    $display("moves: %0d move cycles with a frame picked, %0d lookups of kicked keys",
             moves_during_picks, hot_lookups);
    if (moves_during_picks < S / 64) fail("too few moves met frames");
  endtask

  // hash of the interface reference, bit by bit from K319 down
  function automatic int bucket_of(input key_t key, input logic [31:0] poly);
    logic [31:0] remainder;
    bit feedback;
    remainder = '0;
    for (int position = 319; position >= 0; position--) begin
      feedback  = remainder[31] ^ key[position];
      remainder = remainder << 1;
      if (feedback) remainder ^= poly;
    end
    return int'(remainder) % (S / 8);
  endfunction

  task automatic stash_entries(output int count);
    logic [31:0] value;
    reg_read(REG_TABLE_STATUS, value);
    count = int'(value[20:16]);
  endtask

  // Every stash entry must have both its buckets full, since a delete that frees a slot of one
  // takes a stash entry back into it.
  task automatic check_stash_buckets();
    int used[2][int];
    key_t key;
    int handle;
    bit valid;
    for (int index = 0; index < S; index++) begin
      read_entry(index, key, handle, valid);
      if (valid) begin
        if (used[index/(S/2)].exists((index % (S / 2)) / 4)) used[index/(S/2)][(index%(S/2))/4]++;
        else used[index/(S/2)][(index%(S/2))/4] = 1;
      end
    end
    for (int slot = 0; slot < STASH; slot++) begin
      read_entry(S + slot, key, handle, valid);
      if (!valid) continue;
      for (int way = 0; way < 2; way++) begin
        int bucket;
        bucket = bucket_of(key, way == 0 ? 32'h04C1_1DB7 : 32'h1EDC_6F41);
        if (!used[way].exists(bucket) || used[way][bucket] < 4) begin
          fail($sformatf("stash slot %0d: its bucket %0d of way %0d has room", slot, bucket, way));
        end
      end
    end
  endtask

  // Frames at the full load of the arrival rule, the table filled until the stash is full, then
  // brought to 85% and churned with a delete and an add at a time. No add may be refused, the
  // stash must drain and no frame may miss a key held, a key moved out of the stash included.
  task automatic test_full_load_churn();
    tbl_rsp_t answer;
    key_t key;
    int stash_start;
    int stash_mid;
    int stash_low;
    int stash_now;
    int refused;
    arrival_load = 1'b1;
    forever begin
      key = random_key();
      if (ref_handle.exists(key)) continue;
      add(key, $urandom_range(0, S - 1), answer);
      if (answer.status == TBL_FULL) break;
    end
    stash_entries(stash_start);
    if (stash_start != STASH) fail($sformatf("full table with %0d stash entries", stash_start));
    while (ref_keys.size() * 100 > CHURN_PERCENT * S) begin
      remove(ref_keys[$urandom_range(0, ref_keys.size()-1)], answer);
    end
    stash_entries(stash_mid);
    stash_low = stash_mid;
    refused   = 0;
    for (int count = 0; count < CHURN_ROUNDS * S; count++) begin
      remove(ref_keys[$urandom_range(0, ref_keys.size()-1)], answer);
      do key = random_key(); while (ref_handle.exists(key));
      add(key, $urandom_range(0, S - 1), answer);
      if (answer.status != TBL_OK) refused++;
      if (count % 256 == 255) begin
        stash_entries(stash_now);
        if (stash_now < stash_low) stash_low = stash_now;
      end
    end
    stash_entries(stash_now);
    $display("churn: %0d deletes and adds at %0d%%, stash entries %0d when full, %0d at %0d%%,",
             CHURN_ROUNDS * S, CHURN_PERCENT, stash_start, stash_mid, CHURN_PERCENT);
    $display("churn: lowest %0d, last %0d, %0d moved back, %0d adds refused", stash_low, stash_now,
             returns, refused);
    if (refused != 0) fail($sformatf("%0d adds refused at %0d%% fill", refused, CHURN_PERCENT));
    if (stash_low != 0) fail($sformatf("the stash never drained below %0d entries", stash_low));
    while (ref_keys.size() * 100 < FILL_TARGET_PERCENT * S) begin
      do key = random_key(); while (ref_handle.exists(key));
      add(key, $urandom_range(0, S - 1), answer);
      if (answer.status != TBL_OK) begin
        fail($sformatf("add refused at %0d entries", ref_keys.size()));
        break;
      end
    end
    check_count();
    $display("full load: %0d kick searches, longest %0d cycles; other commands within %0d cycles",
             kick_commands, longest_kick, longest_wait);
    arrival_load = 1'b0;
    lookups_on   = 1'b0;
    check_stash_buckets();
    lookups_on = 1'b1;
  endtask

  initial begin
    logic [31:0] value;
    int clear_cycles;
    errors = 0;
    cmd_pending = 1'b0;
    cmd_busy = 1'b0;
    cmd_key_active = 1'b0;
    lookups_on = 1'b0;
    pick_percent = 60;
    pick_during_moves = 1'b0;
    hot_count = 0;
    hot_next = 0;
    irq_count = 0;
    lookups_checked = 0;
    hot_lookups = 0;
    moves_during_picks = 0;
    arrival_load = 1'b0;
    pending_requests = 0;
    pause_left = 0;
    victims = 0;
    start_cycle = 0;
    longest_wait = 0;
    longest_kick = 0;
    kick_commands = 0;
    returns = 0;
    next_vid = '0;
    bus.wr_valid = 1'b0;
    bus.rd_valid = 1'b0;
    bus.wr_addr = '0;
    bus.wr_data = '0;
    bus.wr_strb = '0;
    bus.rd_addr = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    clear_cycles = 0;
    while (!clear_done) begin
      @(negedge clk);
      clear_cycles++;
    end
    $display("cleared after %0d cycles", clear_cycles);
    if (clear_cycles > 144) fail($sformatf("clearing took %0d cycles", clear_cycles));

    test_registers();
    test_records();
    test_arguments();
    lookups_on = 1'b1;
    test_basic();
    test_record_reads_under_load();
    test_fill();
    test_full_unchanged();
    test_moves_under_load();
    test_full_load_churn();
    lookups_on = 1'b0;
    repeat (20) @(negedge clk);
    check_count();
    reg_read(REG_TABLE_STATUS, value);
    $display("lookups checked: %0d, stash entries: %0d", lookups_checked, value[20:16]);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
