module nt_meter_forward_formal
  import nt_pkg::*;
  import nt_classify_pkg::*;
  import nt_meter_pkg::*;
#(
    parameter  int METER_COUNT = 2,
    localparam int INDEX_W     = $clog2(METER_COUNT)
) (
    input logic                    clk,
    input logic                    rst_n,
    input maint_op_t               op,
    input logic                    maint_slot,
    input logic                    early_valid,
    input logic      [METER_W-1:0] early_index,
    input logic                    in_valid,
    input pipe_rec_t               in_rec
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // the register bus stays idle
  nt_reg_bus_if bus ();

  assign bus.wr_valid = 1'b0;
  assign bus.wr_addr  = '0;
  assign bus.wr_data  = '0;
  assign bus.wr_strb  = '0;
  assign bus.rd_valid = 1'b0;
  assign bus.rd_addr  = '0;

  logic       rsp_valid;
  tbl_rsp_t   rsp;
  logic       out_valid;
  pipe_rec_t  out_rec;
  family_ev_t meter_ev;
  logic       clear_done;

  // frames, commands and their slots are free in every cycle
  nt_meter #(
      .METER_COUNT(METER_COUNT)
  ) u_meter (
      .clk        (clk),
      .rst_n      (rst_n),
      .bus        (bus),
      .op         (op),
      .maint_slot (maint_slot),
      .rsp_valid  (rsp_valid),
      .rsp        (rsp),
      .early_valid(early_valid),
      .early_index(early_index),
      .in_valid   (in_valid),
      .in_rec     (in_rec),
      .out_valid  (out_valid),
      .out_rec    (out_rec),
      .meter_ev   (meter_ev),
      .clear_done (clear_done)
  );

  logic unused_outputs;

  assign unused_outputs = ^{rsp_valid, rsp, out_valid, out_rec, meter_ev, clear_done};

  // the state and configuration of every meter: the ram with the write of this cycle on top
  meter_entry_t               entry        [METER_COUNT];
  logic                       write_enable;
  logic         [INDEX_W-1:0] write_index;
  meter_entry_t               write_entry;
  logic         [INDEX_W-1:0] loop_index;
  meter_entry_t               current;
  logic                       loop_busy;

  for (genvar i = 0; i < METER_COUNT; i++) begin : g_entry
    assign entry[i] = u_meter.u_ram.g_flops.mem[i];
  end

  assign write_enable = u_meter.w12;
  assign write_index = u_meter.p12_index;
  assign write_entry = u_meter.p12_entry;
  assign loop_index = u_meter.p11_index;
  assign current = write_enable && write_index == loop_index ? write_entry : entry[loop_index];
  assign loop_busy = u_meter.p11_kind inside {POS_FRAME, POS_REFRESH, POS_READ};

  // the loop works on its meter's latest state and configuration, the write one ahead included
  always @(posedge clk) begin
    if (rst_n && loop_busy) begin
      assert (u_meter.old11 == current.state);
      assert (u_meter.p11_cfg == current.cfg);
    end
  end

  // no bucket exceeds its burst, in the loop, in a write or in the ram
  always @(posedge clk) begin
    if (rst_n) begin
      if (loop_busy) begin
        assert (u_meter.old11.committed <= burst_level(u_meter.p11_cfg.cbs));
        assert (u_meter.old11.excess <= burst_level(u_meter.p11_cfg.ebs));
      end
      if (u_meter.ram_write_enable) begin
        assert (u_meter.ram_write_data.state.committed <= burst_level(
            u_meter.ram_write_data.cfg.cbs
        ));
        assert (u_meter.ram_write_data.state.excess <= burst_level(u_meter.ram_write_data.cfg.ebs));
      end
    end
  end

  for (genvar i = 0; i < METER_COUNT; i++) begin : g_bound
    always @(posedge clk) begin
      if (rst_n && (!u_meter.clearing || INDEX_W'(i) < u_meter.clear_index)) begin
        assert (entry[i].state.committed <= burst_level(entry[i].cfg.cbs));
        assert (entry[i].state.excess <= burst_level(entry[i].cfg.ebs));
      end
    end
  end

endmodule
