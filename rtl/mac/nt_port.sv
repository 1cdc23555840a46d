module nt_port
  import nt_pkg::*;
  import nt_mm_pkg::*;
  import nt_mac_pkg::*;
#(
    // kept for the port list of the top level
    /* verilator lint_off UNUSEDPARAM */
    parameter int PORT_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_done,
    input  logic                [63:0] gmii_rxd,
    input  logic                [ 7:0] gmii_rxc,
    output logic                [63:0] gmii_txd,
    output logic                [ 7:0] gmii_txc,
           nt_time_if.sink             time_in,
    // the port reads the enables, the maximum frame and the timestamp offsets
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           nt_rx_if.source             rx_express,
           nt_rx_if.source             rx_preempt,
           nt_stream_if.sink           tx_express,
           nt_stream_if.sink           tx_preempt,
    output logic                       tx_ts_valid,
    output logic                [ 7:0] tx_ts_tag,
    output ptp_time_t                  tx_ts,
    output logic                       link_fault,
    input  logic                       hold_request,
    output preempt_state_t             preempt_state,
           nt_reg_bus_if.device        mm_bus,
    output logic                       mm_verify_changed,
    output port_cnt_ev_t               cnt_ev
);

  ptp_time_t             rx_stamp_time;
  elapsed_t              rx_stamp_elapsed;
  ptp_time_t             tx_stamp_time;
  logic                  local_fault;
  logic                  remote_fault;
  // both receive MACs see the same line and find the same faults
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  preempt_local_fault;
  logic                  preempt_remote_fault;
  /* verilator lint_on UNUSEDSIGNAL */

  port_cnt_ev_t          express_rx_cnt_ev;
  port_cnt_ev_t          preempt_rx_cnt_ev;
  port_cnt_ev_t          express_tx_cnt_ev;
  port_cnt_ev_t          preempt_tx_cnt_ev;
  port_cnt_ev_t          merge_cnt_ev;

  logic                  preempt_enable;
  logic                  verify_disable;
  logic           [ 1:0] add_frag_size;
  logic           [ 7:0] verify_time;
  logic                  fast_timer;
  verify_status_e        verify_status;
  logic                  verify_request;
  logic                  verify_sent;
  logic                  verify_received;
  logic                  respond_received;
  logic                  preempt_active;
  logic                  hold_active;
  logic                  merge_frame;
  logic           [ 7:0] start_smd;
  logic           [15:0] resume_code;
  logic                  cut_request;
  logic                  control_request;
  logic           [ 7:0] control_smd;
  logic                  express_waiting;
  logic                  preempt_frame_hold;
  logic                  preempt_frame_begin;
  logic                  preempt_resume_begin;
  logic                  preempt_control_begin;
  // only the preemptable MAC preempts, resumes or sends verify mPackets
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  express_frame_begin;
  logic                  express_resume_begin;
  logic                  express_control_begin;
  logic                  express_suspended;
  logic                  preempt_waiting;
  logic                  preempt_suspended;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  preempt_whole;

  // streams after the transparent clock
  nt_stream_if           express_stream ();
  nt_stream_if           preempt_stream ();
  logic                  express_mac_start;
  logic                  preempt_mac_start;
  logic                  express_no_update;
  logic                  preempt_no_update;
  port_cnt_ev_t          tc_cnt_ev;

  tx_pace_t              express_pace;
  tx_pace_t              preempt_pace;
  logic                  express_busy;
  logic                  express_hold;
  logic           [63:0] express_txd;
  logic           [ 7:0] express_txc;
  logic                  express_on_line;
  logic                  express_ts_valid;
  logic           [ 7:0] express_ts_tag;
  ptp_time_t             express_ts;
  logic                  preempt_busy;
  // the merge holds the preemptable MAC on the express MAC's waiting frame, not its start
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  express_start;
  logic                  preempt_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  preempt_hold;
  logic           [63:0] preempt_txd;
  logic           [ 7:0] preempt_txc;
  logic                  preempt_on_line;
  logic                  preempt_ts_valid;
  logic           [ 7:0] preempt_ts_tag;
  ptp_time_t             preempt_ts;

  // merge sublayer registers and verification
  nt_mm_regs u_mm_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .bus           (mm_bus),
      .preempt_enable(preempt_enable),
      .verify_disable(verify_disable),
      .add_frag_size (add_frag_size),
      .verify_time   (verify_time),
      .fast_timer    (fast_timer),
      .verify_status (verify_status),
      .preempt_active(preempt_active),
      .hold_active   (hold_active)
  );

  nt_mm_verify u_mm_verify (
      .clk             (clk),
      .rst_n           (rst_n),
      .preempt_enable  (preempt_enable),
      .verify_disable  (verify_disable),
      .verify_time     (verify_time),
      .fast_timer      (fast_timer),
      .link_fault      (link_fault),
      .verify_sent     (verify_sent),
      .respond_received(respond_received),
      .verify_request  (verify_request),
      .status          (verify_status),
      .status_changed  (mm_verify_changed)
  );

  // timestamps with the port offsets
  nt_ts_offset u_rx_offset (
      .clk       (clk),
      .now       (time_in.now),
      .offset    (cfg.rx_ts_offset),
      .stamp_time(rx_stamp_time)
  );

  nt_ts_offset u_tx_offset (
      .clk       (clk),
      .now       (time_in.now),
      .offset    (cfg.tx_ts_offset),
      .stamp_time(tx_stamp_time)
  );

  nt_elapsed_offset u_rx_elapsed_offset (
      .clk          (clk),
      .elapsed      (time_in.elapsed),
      .offset       (cfg.rx_ts_offset),
      .stamp_elapsed(rx_stamp_elapsed)
  );

  // receive
  nt_mm_rx u_mm_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .gmii_rxd        (gmii_rxd),
      .gmii_rxc        (gmii_rxc),
      .merge_enable    (preempt_enable),
      .verify_received (verify_received),
      .respond_received(respond_received)
  );

  nt_mac_rx #(
      .PREEMPTABLE(1'b0)
  ) u_express_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .gmii_rxd    (gmii_rxd),
      .gmii_rxc    (gmii_rxc),
      .stamp_time  (rx_stamp_time),
      .stamp_elapsed(rx_stamp_elapsed),
      .rx_enable   (cfg.rx_enable),
      .max_frame   (cfg.max_frame),
      .merge_enable(preempt_enable),
      .rx          (rx_express),
      .local_fault (local_fault),
      .remote_fault(remote_fault),
      .cnt_ev      (express_rx_cnt_ev)
  );

  nt_mac_rx #(
      .PREEMPTABLE(1'b1)
  ) u_preempt_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .gmii_rxd    (gmii_rxd),
      .gmii_rxc    (gmii_rxc),
      .stamp_time  (rx_stamp_time),
      .stamp_elapsed(rx_stamp_elapsed),
      .rx_enable   (cfg.rx_enable),
      .max_frame   (cfg.max_frame),
      .merge_enable(preempt_enable),
      .rx          (rx_preempt),
      .local_fault (preempt_local_fault),
      .remote_fault(preempt_remote_fault),
      .cnt_ev      (preempt_rx_cnt_ev)
  );

  // transparent clock, after every other edit of the frame
  nt_tc_patch u_express_tc (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (tx_express),
      .out          (express_stream),
      .mac_start    (express_mac_start),
      .start_elapsed(time_in.elapsed_ahead),
      .tx_ts_offset (cfg.tx_ts_offset),
      .no_update    (express_no_update)
  );

  nt_tc_patch u_preempt_tc (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (tx_preempt),
      .out          (preempt_stream),
      .mac_start    (preempt_mac_start),
      .start_elapsed(time_in.elapsed_ahead),
      .tx_ts_offset (cfg.tx_ts_offset),
      .no_update    (preempt_no_update)
  );

  // the two MACs never start in one cycle
  always_comb begin
    tc_cnt_ev = '0;
    tc_cnt_ev.inc[CNT_TC_NO_UPDATE] = express_no_update || preempt_no_update;
  end

  // transmit
  nt_mac_tx u_express_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx             (express_stream),
      .stamp_time     (tx_stamp_time),
      .tx_enable      (cfg.tx_enable),
      .local_fault    (local_fault),
      .remote_fault   (remote_fault),
      .hold           (express_hold),
      .frame_hold     (1'b0),
      .merge_frame    (1'b0),
      .start_smd      (SFD),
      .resume_code    (16'd0),
      .cut_request    (1'b0),
      .add_frag_size  (2'd0),
      .control_request(1'b0),
      .control_smd    (SMD_V),
      .pace_in        (preempt_pace),
      .pace_out       (express_pace),
      .busy           (express_busy),
      .start_request  (express_start),
      .start          (express_mac_start),
      .waiting        (express_waiting),
      .frame_begin    (express_frame_begin),
      .resume_begin   (express_resume_begin),
      .control_begin  (express_control_begin),
      .suspended      (express_suspended),
      .line_txd       (express_txd),
      .line_txc       (express_txc),
      .on_line        (express_on_line),
      .ts_valid       (express_ts_valid),
      .ts_tag         (express_ts_tag),
      .ts             (express_ts),
      .cnt_ev         (express_tx_cnt_ev)
  );

  nt_mac_tx u_preempt_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx             (preempt_stream),
      .stamp_time     (tx_stamp_time),
      .tx_enable      (cfg.tx_enable),
      .local_fault    (local_fault),
      .remote_fault   (remote_fault),
      .hold           (preempt_hold),
      .frame_hold     (preempt_frame_hold),
      .merge_frame    (merge_frame),
      .start_smd      (start_smd),
      .resume_code    (resume_code),
      .cut_request    (cut_request),
      .add_frag_size  (add_frag_size),
      .control_request(control_request),
      .control_smd    (control_smd),
      .pace_in        (express_pace),
      .pace_out       (preempt_pace),
      .busy           (preempt_busy),
      .start_request  (preempt_start),
      .start          (preempt_mac_start),
      .waiting        (preempt_waiting),
      .frame_begin    (preempt_frame_begin),
      .resume_begin   (preempt_resume_begin),
      .control_begin  (preempt_control_begin),
      .suspended      (preempt_suspended),
      .line_txd       (preempt_txd),
      .line_txc       (preempt_txc),
      .on_line        (preempt_on_line),
      .ts_valid       (preempt_ts_valid),
      .ts_tag         (preempt_ts_tag),
      .ts             (preempt_ts),
      .cnt_ev         (preempt_tx_cnt_ev)
  );

  nt_mm_tx u_mm_tx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .preempt_enable       (preempt_enable),
      .verify_disable       (verify_disable),
      .verify_status        (verify_status),
      .link_fault           (link_fault),
      .hold_request         (hold_request),
      .verify_request       (verify_request),
      .verify_received      (verify_received),
      .express_busy         (express_busy),
      .express_waiting      (express_waiting),
      .express_txd          (express_txd),
      .express_txc          (express_txc),
      .preempt_busy         (preempt_busy),
      .preempt_frame_begin  (preempt_frame_begin),
      .preempt_resume_begin (preempt_resume_begin),
      .preempt_control_begin(preempt_control_begin),
      .preempt_txd          (preempt_txd),
      .preempt_txc          (preempt_txc),
      .preempt_on_line      (preempt_on_line),
      .express_hold         (express_hold),
      .preempt_hold         (preempt_hold),
      .preempt_frame_hold   (preempt_frame_hold),
      .merge_frame          (merge_frame),
      .start_smd            (start_smd),
      .resume_code          (resume_code),
      .cut_request          (cut_request),
      .control_request      (control_request),
      .control_smd          (control_smd),
      .verify_sent          (verify_sent),
      .preempt_active       (preempt_active),
      .hold_active          (hold_active),
      .gmii_txd             (gmii_txd),
      .gmii_txc             (gmii_txc),
      .cnt_ev               (merge_cnt_ev)
  );

  // preemptable transmit state for the egress guard band
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preempt_whole <= 1'b0;
    end else if (preempt_mac_start) begin
      preempt_whole <= !merge_frame;
    end else if (preempt_control_begin) begin
      preempt_whole <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preempt_state <= '0;
    end else begin
      preempt_state.active <= preempt_active;
      preempt_state.add_frag_size <= add_frag_size;
      preempt_state.sending <= preempt_busy || control_request;
      preempt_state.whole <= preempt_busy && preempt_whole;
      preempt_state.hold <= hold_active;
    end
  end

  // Frames of the two MACs never overlap on the line, so their timestamps and counter events
  // never meet in one cycle.
  assign tx_ts_valid = express_ts_valid || preempt_ts_valid;
  assign tx_ts_tag = preempt_ts_valid ? preempt_ts_tag : express_ts_tag;
  assign tx_ts = preempt_ts_valid ? preempt_ts : express_ts;

  assign link_fault = local_fault || remote_fault;
  assign cnt_ev = express_rx_cnt_ev | preempt_rx_cnt_ev | express_tx_cnt_ev | preempt_tx_cnt_ev
      | merge_cnt_ev | tc_cnt_ev;

endmodule
