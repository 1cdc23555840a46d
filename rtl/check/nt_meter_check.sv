module nt_meter_check
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_meter_pkg::*;
#(
    parameter  int METER_COUNT = 1024,
    localparam int INDEX_W     = $clog2(METER_COUNT)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cmd_take,
    input logic                       maint_slot,
    input logic                       rsp_valid,
    input logic                       early_valid,
    input logic         [METER_W-1:0] early_index,
    input logic                       in_valid,
    input pipe_rec_t                  in_rec,
    input logic                       clear_done,
    input logic                       write_enable,
    input logic                       write_all_tiles,
    input logic         [INDEX_W-1:0] write_index,
    input meter_entry_t               write_data,
    input logic         [INDEX_W-1:0] loop_index,
    input meter_state_t               loop_state,
    input meter_cfg_t                 loop_cfg,
    input logic                       loop_busy
);

  logic cmd_open;

  // only the levels and bursts are checked here
  logic unused_fields;

  assign unused_fields = ^{in_rec, write_data, loop_state, loop_cfg};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open <= 1'b0;
    end else if (cmd_take) begin
      cmd_open <= 1'b1;
    end else if (rsp_valid) begin
      cmd_open <= 1'b0;
    end
  end

  // buckets
  committed_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable |-> write_data.state.committed <= burst_level(
      write_data.cfg.cbs
  ));

  excess_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable |-> write_data.state.excess <= burst_level(
      write_data.cfg.ebs
  ));

  loop_committed_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_busy |-> loop_state.committed <= burst_level(
      loop_cfg.cbs
  ));

  loop_excess_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_busy |-> loop_state.excess <= burst_level(
      loop_cfg.ebs
  ));

  // commands
  command_in_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> maint_slot);

  one_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !cmd_open);

  answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> cmd_open && !cmd_take);

  // the early index names the meter the record carries two cycles later
  early_then_record :
  assert property (@(posedge clk) disable iff (!rst_n) early_valid |-> ##2 in_valid);

  // a frame that takes tokens must have named the same meter early
  record_had_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_rec.meter_valid && !in_rec.discard && !in_rec.stream_bypass |->
          $past(
      early_valid, 2
  ) && $past(
      early_index, 2
  ) == in_rec.meter);

  clear_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) clear_done |=> clear_done);

  // every meter as last written, beside the ram
  meter_entry_t written[METER_COUNT];
  meter_entry_t latest;

  // a write to every tile writes each meter in the same tile row
  function automatic logic same_row(logic [INDEX_W-1:0] first, logic [INDEX_W-1:0] second);
    return (32'(first) % RAM_TILE_DEPTH) == (32'(second) % RAM_TILE_DEPTH);
  endfunction

  always_ff @(posedge clk) begin
    if (write_enable && write_all_tiles) begin
      for (int index = 0; index < METER_COUNT; index++) begin
        if (same_row(INDEX_W'(index), write_index)) begin
          written[index] <= write_data;
        end
      end
    end else if (write_enable) begin
      written[write_index] <= write_data;
    end
  end

  logic loop_written;

  always_comb begin
    if (write_all_tiles) begin
      loop_written = same_row(write_index, loop_index);
    end else begin
      loop_written = write_index == loop_index;
    end
  end

  assign latest = write_enable && loop_written ? write_data : written[loop_index];

  // the stamp is not compared, because the loop carries none
  logic unused_stamp;

  assign unused_stamp = ^latest.stamp;

  // the loop works on the latest state of its meter, the write in the cycle ahead included
  loop_state_is_latest :
  assert property (@(posedge clk) disable iff (!rst_n) loop_busy |-> loop_state == latest.state)
  else $error("meter %0d updated from a stale state", loop_index);

  loop_cfg_is_latest :
  assert property (@(posedge clk) disable iff (!rst_n) loop_busy |-> loop_cfg == latest.cfg)
  else $error("meter %0d updated with a stale configuration", loop_index);

endmodule
