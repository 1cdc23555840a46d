module nt_regs_check
  import nt_pkg::*;
#(
    parameter int ADDR_W = 16,
    parameter int IRQ_W  = 5
) (
    input logic clk,
    input logic rst_n,

    // management port
    input logic              awvalid,
    input logic              awready,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       2:0] awprot,
    input logic              wvalid,
    input logic              wready,
    input logic [      31:0] wdata,
    input logic [       3:0] wstrb,
    input logic              bvalid,
    input logic              bready,
    input logic [       1:0] bresp,
    input logic              arvalid,
    input logic              arready,
    input logic [ADDR_W-1:0] araddr,
    input logic [       2:0] arprot,
    input logic              rvalid,
    input logic              rready,
    input logic [      31:0] rdata,
    input logic [       1:0] rresp,

    // table commands
    input logic                               init_done,
    input logic                               tbl_req_valid,
    input logic                               tbl_req_ready,
    input tbl_id_e                            tbl_req_table,
    input tbl_op_e                            tbl_req_op,
    input logic    [              15:0]       tbl_req_index,
    input logic    [TBL_DATA_WORDS-1:0][31:0] tbl_req_data,
    input logic                               tbl_rsp_valid,

    // counter reads
    input logic        cnt_req_valid,
    input logic        cnt_req_ready,
    input logic [15:0] cnt_req_index,
    input logic        cnt_rsp_valid,

    // interrupt
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic             irq
);

  logic [1:0] writes_addressed;
  logic [1:0] writes_with_data;
  logic       read_open;
  logic       tbl_open;
  logic       cnt_open;

  // transfers in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_addressed <= '0;
      writes_with_data <= '0;
      read_open <= 1'b0;
      tbl_open <= 1'b0;
      cnt_open <= 1'b0;
    end else begin
      writes_addressed <= writes_addressed + 2'(awvalid && awready) - 2'(bvalid && bready);
      writes_with_data <= writes_with_data + 2'(wvalid && wready) - 2'(bvalid && bready);
      if (arvalid && arready) begin
        read_open <= 1'b1;
      end else if (rvalid && rready) begin
        read_open <= 1'b0;
      end
      if (tbl_req_valid && tbl_req_ready && !tbl_rsp_valid) begin
        tbl_open <= 1'b1;
      end else if (tbl_rsp_valid) begin
        tbl_open <= 1'b0;
      end
      if (cnt_req_valid && cnt_req_ready && !cnt_rsp_valid) begin
        cnt_open <= 1'b1;
      end else if (cnt_rsp_valid) begin
        cnt_open <= 1'b0;
      end
    end
  end

  // manager holds each request until it is taken
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awprot
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ));

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arprot
  ));

  // responses held until taken
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> writes_addressed != '0 && writes_with_data != '0);

  write_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_addressed <= 2'd2 && writes_with_data <= 2'd2);

  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) arready |-> !read_open);

  r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_open);

  quiet_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !bvalid && !rvalid);

  ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> awready && wready && arready);

  // table command: one at a time, held until taken, none before initialization
  tbl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req_valid && !tbl_req_ready |=> tbl_req_valid && $stable(
      tbl_req_table
  ) && $stable(
      tbl_req_op
  ) && $stable(
      tbl_req_index
  ) && $stable(
      tbl_req_data
  ));

  tbl_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid |-> !tbl_open);

  tbl_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_rsp_valid |-> tbl_open || (tbl_req_valid && tbl_req_ready));

  tbl_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid |-> init_done);

  // counter read: one at a time, held until taken
  cnt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_req_valid && !cnt_req_ready |=> cnt_req_valid && $stable(
      cnt_req_index
  ));

  cnt_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_req_valid |-> !cnt_open);

  cnt_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rsp_valid |-> cnt_open);

  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

endmodule
