module nt_bridge
  import nt_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int STREAM_TABLE_SIZE = 4096,
    parameter int METER_COUNT = 1024,
    parameter int FRER_HISTORY = 32,
    parameter int GCL_DEPTH = 64,
    localparam int NUM_BANKS = NUM_PORTS / 2,
    localparam int NUM_CHANNELS = 2 * NUM_PORTS + 1,
    localparam int HOST_CHANNEL = 2 * NUM_PORTS,
    localparam int AXIL_ADDR_W = 16
) (
    input logic clk,
    input logic rst_n,

    // 25GMII
    input  logic [NUM_PORTS-1:0][63:0] gmii_rxd,
    input  logic [NUM_PORTS-1:0][ 7:0] gmii_rxc,
    output logic [NUM_PORTS-1:0][63:0] gmii_txd,
    output logic [NUM_PORTS-1:0][ 7:0] gmii_txc,

    // host stream into the bridge
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    input  logic [63:0] s_axis_tdata,
    input  logic [ 7:0] s_axis_tkeep,
    input  logic        s_axis_tlast,

    // host stream out of the bridge
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic [ 7:0] m_axis_tkeep,
    output logic        m_axis_tlast,

    // management
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic irq
);

  // build checks
  if (!(NUM_PORTS inside {4, 8})) begin : g_bad_ports
    $error("NUM_PORTS must be 4 or 8");
  end
  if (STREAM_TABLE_SIZE < 1024 || STREAM_TABLE_SIZE > 8192 ||
      (STREAM_TABLE_SIZE & (STREAM_TABLE_SIZE - 1)) != 0) begin : g_bad_stream_table
    $error("STREAM_TABLE_SIZE must be a power of two from 1024 to 8192");
  end
  if (METER_COUNT < 256 || METER_COUNT > 4096) begin : g_bad_meters
    $error("METER_COUNT must lie in 256 to 4096");
  end
  if (FRER_HISTORY < 2 || FRER_HISTORY > 32) begin : g_bad_history
    $error("FRER_HISTORY must lie in 2 to 32");
  end
  if (GCL_DEPTH < 16 || GCL_DEPTH > 256) begin : g_bad_gcl
    $error("GCL_DEPTH must lie in 16 to 256");
  end

  cfg_t         cfg;
  logic         init_done;
  port_mask_t   link_fault;
  port_mask_t   desc_avail;
  port_cnt_ev_t [MAX_DEST-1:0] port_cnt_ev;
  port_cnt_ev_t [MAX_DEST-1:0] mac_cnt_ev;
  port_cnt_ev_t [MAX_DEST-1:0] classify_cnt_ev;
  port_cnt_ev_t [MAX_DEST-1:0] egress_cnt_ev;
  logic         buffer_clear_done;
  logic         classify_clear_done;
  logic         egress_clear_done;
  logic         stats_clear_done;

  nt_time_if time_now ();
  nt_time_if host_time ();
  nt_time_if egress_time ();
  nt_time_ctl_if time_ctl ();
  time_view_t time_next;
  nt_axil_if #(.ADDR_W(AXIL_ADDR_W)) axil ();
  nt_tbl_cmd_if tbl_cmd ();
  nt_cnt_rd_if cnt_rd ();
  nt_txts_if #(.N(MAX_PORTS)) txts ();

  nt_rx_if rx_channel[NUM_CHANNELS] ();
  nt_stream_if tx_channel[NUM_CHANNELS] ();
  nt_rx_bus_if #(.N(NUM_CHANNELS)) rx_bus ();
  nt_stream_bus_if #(.N(NUM_CHANNELS)) tx_bus ();
  nt_wr_done_if #(.N(NUM_CHANNELS)) wr_done ();
  nt_req_if #(.N(NUM_CHANNELS)) ingress_req ();
  nt_verdict_if verdict ();
  nt_admit_if admit ();
  nt_enq_if enq ();
  nt_bank_rd_if #(.NB(NUM_BANKS)) bank_rd ();
  nt_free_if #(.NB(NUM_BANKS)) cell_free ();
  nt_credit_if #(.N(NUM_CHANNELS)) credit ();

  // register regions held by the units
  nt_reg_bus_if family_bus ();
  nt_reg_bus_if stream_bus ();
  nt_reg_bus_if filter_bus ();
  nt_reg_bus_if meter_bus ();
  nt_reg_bus_if frer_bus ();
  nt_reg_bus_if sched_bus ();
  nt_reg_bus_if mm_bus ();
  nt_reg_bus_if edit_bus ();

  logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] unit_irq;
  logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] classify_irq;
  logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] egress_irq;
  logic [nt_regs_pkg::IRQ_W-1:nt_regs_pkg::IRQ_UNIT_FIRST] port_irq;
  logic [MAX_PORTS-1:0] mm_verify_changed;
  family_ev_t [FAMILY_NUM-1:0] family_ev;
  family_ev_t recovery_individual_ev;
  logic [MAX_PORTS-1:0] hold_request;
  nt_mm_pkg::preempt_state_t [MAX_PORTS-1:0] preempt_state;

  assign init_done = buffer_clear_done && classify_clear_done && egress_clear_done
      && stats_clear_done;

  // reset stages
  // The pin's reset is registered once and then once for each unit, so every unit enters and leaves reset
  // two cycles after rst_n and its own reset net starts at a register. Synthesis must keep the unit
  // registers apart although they are equal.
  logic rst_pin_n;
  logic regs_rst_n;
  logic stats_rst_n;
  logic time_base_rst_n;
  logic host_time_rst_n;
  logic egress_time_rst_n;
  logic mm_rst_n;
  logic host_port_rst_n;
  logic ingress_rst_n;
  logic classify_rst_n;
  logic buffer_rst_n;
  logic egress_rst_n;
  logic [NUM_PORTS-1:0] port_rst_n;
  logic [NUM_PORTS-1:0] port_time_rst_n;

  always_ff @(posedge clk) begin
    rst_pin_n <= rst_n;
  end

  always_ff @(posedge clk) begin
    regs_rst_n <= rst_pin_n;
    stats_rst_n <= rst_pin_n;
    time_base_rst_n <= rst_pin_n;
    host_time_rst_n <= rst_pin_n;
    egress_time_rst_n <= rst_pin_n;
    mm_rst_n <= rst_pin_n;
    host_port_rst_n <= rst_pin_n;
    ingress_rst_n <= rst_pin_n;
    classify_rst_n <= rst_pin_n;
    buffer_rst_n <= rst_pin_n;
    egress_rst_n <= rst_pin_n;
    port_rst_n <= {NUM_PORTS{rst_pin_n}};
    port_time_rst_n <= {NUM_PORTS{rst_pin_n}};
  end

  // management port
  assign axil.awvalid = s_axil_awvalid;
  assign axil.awaddr = s_axil_awaddr;
  assign axil.awprot = s_axil_awprot;
  assign axil.wvalid = s_axil_wvalid;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign axil.bready = s_axil_bready;
  assign axil.arvalid = s_axil_arvalid;
  assign axil.araddr = s_axil_araddr;
  assign axil.arprot = s_axil_arprot;
  assign axil.rready = s_axil_rready;
  assign s_axil_awready = axil.awready;
  assign s_axil_wready = axil.wready;
  assign s_axil_bvalid = axil.bvalid;
  assign s_axil_bresp = axil.bresp;
  assign s_axil_arready = axil.arready;
  assign s_axil_rvalid = axil.rvalid;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;

  nt_regs #(
      .NUM_PORTS        (NUM_PORTS),
      .STREAM_TABLE_SIZE(STREAM_TABLE_SIZE),
      .METER_COUNT      (METER_COUNT),
      .FRER_HISTORY     (FRER_HISTORY),
      .GCL_DEPTH        (GCL_DEPTH)
  ) u_regs (
      .clk       (clk),
      .rst_n     (regs_rst_n),
      .init_done (init_done),
      .axil      (axil.subordinate),
      .cfg       (cfg),
      .time_ctl  (time_ctl.client),
      .tbl       (tbl_cmd.client),
      .cnt_rd    (cnt_rd.client),
      .txts      (txts.sink),
      .family_bus(family_bus.host),
      .stream_bus(stream_bus.host),
      .filter_bus(filter_bus.host),
      .meter_bus (meter_bus.host),
      .frer_bus  (frer_bus.host),
      .sched_bus (sched_bus.host),
      .mm_bus    (mm_bus.host),
      .edit_bus  (edit_bus.host),
      .link_fault(link_fault),
      .unit_irq  (unit_irq),
      .irq       (irq)
  );

  assign unit_irq = classify_irq | egress_irq | port_irq;

  always_comb begin
    port_irq = '0;
    port_irq[nt_regs_pkg::IRQ_MM_VERIFY] = |mm_verify_changed;
  end

  nt_stats #(
      .NUM_PORTS  (NUM_PORTS),
      .METER_COUNT(METER_COUNT)
  ) u_stats (
      .clk                   (clk),
      .rst_n                 (stats_rst_n),
      .events                (port_cnt_ev),
      .family_ev             (family_ev),
      .recovery_individual_ev(recovery_individual_ev),
      .family_bus            (family_bus.device),
      .rd                    (cnt_rd.server),
      .clear_done            (stats_clear_done)
  );

  nt_time_base u_time_base (
      .clk      (clk),
      .rst_n    (time_base_rst_n),
      .ctl      (time_ctl.server),
      .time_out (time_now.source),
      .time_next(time_next)
  );

  // registered copies of the time near their consumers
  nt_time_copy u_host_time (
      .clk      (clk),
      .rst_n    (host_time_rst_n),
      .time_next(time_next),
      .time_out (host_time.source)
  );

  nt_time_copy u_egress_time (
      .clk      (clk),
      .rst_n    (egress_time_rst_n),
      .time_next(time_next),
      .time_out (egress_time.source)
  );

  // MAC merge registers, 0x100 a port
  logic     [MAX_PORTS-1:0] mm_wr_ack;
  logic     [MAX_PORTS-1:0] mm_wr_err;
  logic     [MAX_PORTS-1:0] mm_rd_ack;
  logic     [MAX_PORTS-1:0] mm_rd_err;
  logic     [MAX_PORTS-1:0][31:0] mm_rd_data;
  logic                     mm_wr_absent;
  logic                     mm_rd_absent;

  always_ff @(posedge clk) begin
    if (!mm_rst_n) begin
      mm_wr_absent <= 1'b0;
      mm_rd_absent <= 1'b0;
    end else begin
      mm_wr_absent <= mm_bus.wr_valid && mm_bus.wr_addr[11:8] >= 4'(NUM_PORTS);
      mm_rd_absent <= mm_bus.rd_valid && mm_bus.rd_addr[11:8] >= 4'(NUM_PORTS);
    end
  end

  assign mm_bus.wr_ack = mm_wr_absent || |mm_wr_ack;
  assign mm_bus.wr_err = mm_wr_absent || |(mm_wr_ack & mm_wr_err);
  assign mm_bus.rd_ack = mm_rd_absent || |mm_rd_ack;
  assign mm_bus.rd_err = mm_rd_absent || |(mm_rd_ack & mm_rd_err);

  always_comb begin
    mm_bus.rd_data = '0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (mm_rd_ack[p]) begin
        mm_bus.rd_data = mm_rd_data[p];
      end
    end
  end

  // ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    nt_reg_bus_if port_mm_bus ();
    nt_time_if port_time ();

    nt_time_copy u_time_copy (
        .clk      (clk),
        .rst_n    (port_time_rst_n[p]),
        .time_next(time_next),
        .time_out (port_time.source)
    );

    assign port_mm_bus.wr_valid = mm_bus.wr_valid && mm_bus.wr_addr[11:8] == 4'(p);
    assign port_mm_bus.wr_addr = {4'd0, mm_bus.wr_addr[7:0]};
    assign port_mm_bus.wr_data = mm_bus.wr_data;
    assign port_mm_bus.wr_strb = mm_bus.wr_strb;
    assign port_mm_bus.rd_valid = mm_bus.rd_valid && mm_bus.rd_addr[11:8] == 4'(p);
    assign port_mm_bus.rd_addr = {4'd0, mm_bus.rd_addr[7:0]};
    assign mm_wr_ack[p] = port_mm_bus.wr_ack;
    assign mm_wr_err[p] = port_mm_bus.wr_err;
    assign mm_rd_ack[p] = port_mm_bus.rd_ack;
    assign mm_rd_err[p] = port_mm_bus.rd_err;
    assign mm_rd_data[p] = port_mm_bus.rd_data;

    nt_port #(
        .PORT_INDEX(p)
    ) u_port (
        .clk        (clk),
        .rst_n      (port_rst_n[p]),
        .init_done  (init_done),
        .gmii_rxd   (gmii_rxd[p]),
        .gmii_rxc   (gmii_rxc[p]),
        .gmii_txd   (gmii_txd[p]),
        .gmii_txc   (gmii_txc[p]),
        .time_in    (port_time.sink),
        .cfg        (cfg.port[p]),
        .rx_express (rx_channel[2*p].source),
        .rx_preempt (rx_channel[2*p+1].source),
        .tx_express (tx_channel[2*p].sink),
        .tx_preempt (tx_channel[2*p+1].sink),
        .tx_ts_valid(txts.valid[p]),
        .tx_ts_tag  (txts.tag[p]),
        .tx_ts      (txts.ts[p]),
        .link_fault (link_fault[p]),
        .hold_request(hold_request[p]),
        .preempt_state(preempt_state[p]),
        .mm_bus     (port_mm_bus.device),
        .mm_verify_changed(mm_verify_changed[p]),
        .cnt_ev     (mac_cnt_ev[p])
    );
  end

  for (genvar p = NUM_PORTS; p < MAX_PORTS; p++) begin : g_no_port
    assign txts.valid[p] = 1'b0;
    assign txts.tag[p] = '0;
    assign txts.ts[p] = '0;
    assign link_fault[p] = 1'b0;
    assign mac_cnt_ev[p] = '0;
    assign mm_wr_ack[p] = 1'b0;
    assign mm_wr_err[p] = 1'b0;
    assign mm_rd_ack[p] = 1'b0;
    assign mm_rd_err[p] = 1'b0;
    assign mm_rd_data[p] = '0;
    assign mm_verify_changed[p] = 1'b0;
    assign preempt_state[p] = '0;

    logic unused_hold;
    assign unused_hold = hold_request[p];
  end

  assign link_fault[HOST_PORT] = 1'b0;

  nt_host_port u_host_port (
      .clk          (clk),
      .rst_n        (host_port_rst_n),
      .init_done    (init_done),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .time_in      (host_time.sink),
      .cfg          (cfg.port[HOST_PORT]),
      .rx           (rx_channel[HOST_CHANNEL].source),
      .tx           (tx_channel[HOST_CHANNEL].sink),
      .cnt_ev       (mac_cnt_ev[HOST_PORT])
  );

  // channel bundles
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    assign rx_bus.valid[c] = rx_channel[c].valid;
    assign rx_bus.data[c] = rx_channel[c].data;
    assign rx_bus.keep[c] = rx_channel[c].keep;
    assign rx_bus.sop[c] = rx_channel[c].sop;
    assign rx_bus.eop[c] = rx_channel[c].eop;
    assign rx_bus.status[c] = rx_channel[c].status;
    assign rx_bus.ts[c] = rx_channel[c].ts;
    assign rx_bus.elapsed[c] = rx_channel[c].elapsed;
    assign rx_bus.host[c] = rx_channel[c].host;

    assign tx_channel[c].valid = tx_bus.valid[c];
    assign tx_channel[c].data = tx_bus.data[c];
    assign tx_channel[c].keep = tx_bus.keep[c];
    assign tx_channel[c].sop = tx_bus.sop[c];
    assign tx_channel[c].eop = tx_bus.eop[c];
    assign tx_channel[c].err = tx_bus.err[c];
    assign tx_channel[c].meta = tx_bus.meta[c];
    assign tx_channel[c].start_ok = tx_bus.start_ok[c];
    assign tx_bus.ready[c] = tx_channel[c].ready;
  end

  nt_ingress #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ingress (
      .clk    (clk),
      .rst_n  (ingress_rst_n),
      .rx     (rx_bus.sink),
      .wr_done(wr_done.sink),
      .req    (ingress_req.source)
  );

  nt_classify #(
      .NUM_PORTS        (NUM_PORTS),
      .STREAM_TABLE_SIZE(STREAM_TABLE_SIZE),
      .METER_COUNT      (METER_COUNT),
      .FRER_HISTORY     (FRER_HISTORY),
      .GCL_DEPTH        (GCL_DEPTH)
  ) u_classify (
      .clk                   (clk),
      .rst_n                 (classify_rst_n),
      .cfg                   (cfg),
      .time_in               (time_now.sink),
      .req                   (ingress_req.sink),
      .verdict               (verdict.source),
      .admit                 (admit.client),
      .enq                   (enq.source),
      .tbl                   (tbl_cmd.server),
      .stream_bus            (stream_bus.device),
      .filter_bus            (filter_bus.device),
      .meter_bus             (meter_bus.device),
      .frer_bus              (frer_bus.device),
      .irq_event             (classify_irq),
      .family_ev             (family_ev),
      .recovery_individual_ev(recovery_individual_ev),
      .cnt_ev                (classify_cnt_ev),
      .clear_done            (classify_clear_done)
  );

  nt_buffer #(
      .NUM_PORTS(NUM_PORTS)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (buffer_rst_n),
      .cfg       (cfg),
      .rx        (rx_bus.sink),
      .wr_done   (wr_done.source),
      .verdict   (verdict.sink),
      .admit     (admit.server),
      .desc_avail(desc_avail),
      .bank_rd   (bank_rd.server),
      .free      (cell_free.sink),
      .credit    (credit.sink),
      .clear_done(buffer_clear_done)
  );

  nt_egress #(
      .NUM_PORTS(NUM_PORTS),
      .GCL_DEPTH(GCL_DEPTH)
  ) u_egress (
      .clk       (clk),
      .rst_n     (egress_rst_n),
      .init_done (init_done),
      .cfg       (cfg),
      .time_in   (egress_time.sink),
      .enq       (enq.sink),
      .desc_avail(desc_avail),
      .bank_rd   (bank_rd.client),
      .free      (cell_free.source),
      .credit    (credit.source),
      .tx        (tx_bus.source),
      .link_fault(link_fault),
      .preempt_state(preempt_state),
      .sched_bus (sched_bus.device),
      .edit_bus  (edit_bus.device),
      .hold_request(hold_request),
      .irq_event (egress_irq),
      .cnt_ev    (egress_cnt_ev),
      .clear_done(egress_clear_done)
  );

  // counter events; each source drives only its own counters
  for (genvar p = 0; p < MAX_DEST; p++) begin : g_cnt_ev
    assign port_cnt_ev[p] = mac_cnt_ev[p] | classify_cnt_ev[p] | egress_cnt_ev[p];
  end

endmodule
