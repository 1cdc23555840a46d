module nt_host_port
  import nt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    init_done,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic             [63:0] s_axis_tdata,
    input  logic             [ 7:0] s_axis_tkeep,
    input  logic                    s_axis_tlast,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic             [63:0] m_axis_tdata,
    output logic             [ 7:0] m_axis_tkeep,
    output logic                    m_axis_tlast,
           nt_time_if.sink          time_in,
    input  port_cfg_t               cfg,
           nt_rx_if.source          rx,
           nt_stream_if.sink        tx,
    output port_cnt_ev_t            cnt_ev
);

  localparam int MIN_HOST_BYTES = MIN_FRAME - FCS_BYTES;
  localparam int RX_DELAY = 3;
  localparam int COUNT_W = LEN_W + 1;

  // the host sends no FCS, so its limit is the port's maximum less four bytes, floored at zero
  logic [COUNT_W-1:0] max_host_bytes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_host_bytes <= COUNT_W'(DEFAULT_MAX_FRAME - FCS_BYTES);
    end else if (cfg.max_frame < LEN_W'(FCS_BYTES)) begin
      max_host_bytes <= '0;
    end else begin
      max_host_bytes <= COUNT_W'(cfg.max_frame) - COUNT_W'(FCS_BYTES);
    end
  end

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        sop;
    logic        eop;
    rx_status_t  status;
    ptp_time_t   ts;
    elapsed_t    elapsed;
    host_hdr_t   host;
  } rx_stage_t;

  typedef enum logic [1:0] {
    IN_PREFIX0,
    IN_PREFIX1,
    IN_FRAME,
    IN_DISCARD
  } in_state_e;

  typedef enum logic [1:0] {
    OUT_PREFIX0,
    OUT_PREFIX1,
    OUT_FRAME
  } out_state_e;

  function automatic logic [3:0] keep_bytes(input logic [7:0] keep);
    logic [3:0] count = '0;
    for (int i = 0; i < 8; i++) begin
      count += 4'(keep[i]);
    end
    return count;
  endfunction

  // host to bridge
  logic                     accept_ready;
  logic                     accept;
  in_state_e                in_state;
  host_hdr_t                prefix_host;
  logic      [ COUNT_W-1:0] frame_bytes;
  logic      [ COUNT_W-1:0] frame_bytes_next;
  logic                     first_word;
  logic      [        63:0] held_data;
  logic      [         7:0] held_keep;
  logic      [   LEN_W-1:0] held_length;
  logic                     held_sop;
  ptp_time_t                held_ts;
  elapsed_t                 held_elapsed;
  logic                     stage_in_valid;
  logic                     stage_in_runt_only;
  rx_stage_t                stage_in;
  logic      [RX_DELAY-1:0] stage_valid;
  logic      [RX_DELAY-1:0] stage_runt_only;
  rx_stage_t [RX_DELAY-1:0] stage;

  // ready only once the block is initialized and never in a reset cycle
  assign s_axis_tready = accept_ready && rst_n;
  assign accept = s_axis_tvalid && s_axis_tready;
  assign frame_bytes_next = frame_bytes + COUNT_W'(keep_bytes(s_axis_tkeep));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_ready <= 1'b0;
    end else begin
      accept_ready <= init_done;
    end
  end

  always_comb begin
    stage_in_valid = 1'b0;
    stage_in_runt_only = 1'b0;
    stage_in = '0;
    stage_in.host = prefix_host;
    stage_in.ts = time_in.now;
    stage_in.elapsed = time_in.elapsed;
    stage_in.data = s_axis_tdata;
    stage_in.keep = s_axis_tkeep;
    stage_in.sop = first_word;
    stage_in.status.length = frame_bytes_next[LEN_W-1:0];
    if (accept) begin
      unique case (in_state)
        IN_PREFIX0, IN_PREFIX1: begin
          stage_in_runt_only = s_axis_tlast;
        end

        IN_FRAME: begin
          if (s_axis_tlast) begin
            stage_in_valid = 1'b1;
            stage_in.eop   = 1'b1;
            // oversize before runt, as on the network ports, which only a MAX_FRAME under 64 shows
            if (frame_bytes_next > max_host_bytes) begin
              stage_in.status.err = RX_OVERSIZE;
            end else if (frame_bytes_next < COUNT_W'(MIN_HOST_BYTES)) begin
              stage_in.status.err = RX_RUNT;
            end else begin
              stage_in.status.err = RX_OK;
            end
          end else begin
            // the word that passes the limit is held back as the eop beat
            stage_in_valid = (frame_bytes_next <= max_host_bytes);
          end
        end

        IN_DISCARD: begin
          if (s_axis_tlast) begin
            stage_in_valid = 1'b1;
            stage_in.eop = 1'b1;
            // a first word over the limit is the frame's only beat, so it keeps its sop and time
            stage_in.sop = held_sop;
            stage_in.ts = held_ts;
            stage_in.elapsed = held_elapsed;
            stage_in.data = held_data;
            stage_in.keep = held_keep;
            stage_in.status.err = RX_OVERSIZE;
            stage_in.status.length = held_length;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_state <= IN_PREFIX0;
      frame_bytes <= '0;
      first_word <= 1'b0;
      held_sop <= 1'b0;
    end else if (accept) begin
      unique case (in_state)
        IN_PREFIX0: begin
          in_state <= s_axis_tlast ? IN_PREFIX0 : IN_PREFIX1;
        end

        IN_PREFIX1: begin
          in_state <= s_axis_tlast ? IN_PREFIX0 : IN_FRAME;
          first_word <= !s_axis_tlast;
          frame_bytes <= '0;
        end

        IN_FRAME: begin
          first_word  <= 1'b0;
          frame_bytes <= frame_bytes_next;
          if (s_axis_tlast) begin
            in_state <= IN_PREFIX0;
          end else if (frame_bytes_next > max_host_bytes) begin
            in_state <= IN_DISCARD;
            held_sop <= first_word;
          end
        end

        IN_DISCARD: begin
          if (s_axis_tlast) begin
            in_state <= IN_PREFIX0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept && in_state == IN_PREFIX0) begin
      prefix_host.directed <= s_axis_tdata[MAX_DEST-1:0];
      prefix_host.ts_request <= s_axis_tdata[16];
      prefix_host.ts_tag <= s_axis_tdata[31:24];
      prefix_host.class_valid <= s_axis_tdata[35];
      prefix_host.tclass <= s_axis_tdata[34:32];
    end
    if (accept && in_state == IN_FRAME && !s_axis_tlast
        && frame_bytes_next > max_host_bytes) begin
      held_data <= s_axis_tdata;
      held_keep <= s_axis_tkeep;
      held_length <= frame_bytes_next[LEN_W-1:0];
      held_ts <= time_in.now;
      held_elapsed <= time_in.elapsed;
    end
  end

  // fixed delay to the receive channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_runt_only <= '0;
    end else begin
      stage_valid <= {stage_valid[RX_DELAY-2:0], stage_in_valid};
      stage_runt_only <= {stage_runt_only[RX_DELAY-2:0], stage_in_runt_only};
    end
  end

  always_ff @(posedge clk) begin
    stage <= {stage[RX_DELAY-2:0], stage_in};
  end

  rx_stage_t rx_out;
  logic rx_out_valid;

  assign rx_out = stage[RX_DELAY-1];
  assign rx_out_valid = stage_valid[RX_DELAY-1];
  assign rx.valid = rx_out_valid;
  assign rx.data = rx_out.data;
  assign rx.keep = rx_out.keep;
  assign rx.sop = rx_out_valid && rx_out.sop;
  assign rx.eop = rx_out_valid && rx_out.eop;
  assign rx.status = rx_out.status;
  assign rx.ts = rx_out.ts;
  assign rx.elapsed = rx_out.elapsed;
  assign rx.host = rx_out.host;

  // bridge to host
  out_state_e out_state;
  logic out_valid;
  logic out_load;
  logic [63:0] out_data;
  logic [7:0] out_keep;
  logic out_last;
  logic [LEN_W-1:0] tx_length;
  logic tx_done;
  logic [63:0] prefix_word0;
  logic [63:0] prefix_word1;
  ptp_time_t tx_ts;

  assign out_load = !out_valid || m_axis_tready;
  assign tx.ready = out_load && (out_state == OUT_FRAME);
  assign tx_done = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign tx_ts = tx.meta.ingress_ts;

  always_comb begin
    prefix_word0 = '0;
    prefix_word0[3:0] = tx.meta.src_port;
    prefix_word0[11:8] = tx.meta.edit.host_reason;
    prefix_word0[16+LEN_W-1:16] = tx.meta.length;
    prefix_word0[63:32] = tx_ts.ns;
    prefix_word1 = '0;
    prefix_word1[47:0] = tx_ts.sec;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_state <= OUT_PREFIX0;
      out_valid <= 1'b0;
    end else if (out_load) begin
      unique case (out_state)
        OUT_PREFIX0: begin
          out_valid <= tx.valid && tx.sop;
          if (tx.valid && tx.sop) begin
            out_state <= OUT_PREFIX1;
          end
        end

        OUT_PREFIX1: begin
          out_valid <= 1'b1;
          out_state <= OUT_FRAME;
        end

        OUT_FRAME: begin
          out_valid <= tx.valid;
          if (tx.valid && tx.eop) begin
            out_state <= OUT_PREFIX0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      case (out_state)
        OUT_PREFIX0: begin
          out_data  <= prefix_word0;
          out_keep  <= '1;
          out_last  <= 1'b0;
          tx_length <= tx.meta.length;
        end

        OUT_PREFIX1: begin
          out_data <= prefix_word1;
          out_keep <= '1;
          out_last <= 1'b0;
        end

        default: begin
          out_data <= tx.data;
          out_keep <= tx.keep;
          out_last <= tx.eop;
        end
      endcase
    end
  end

  // nothing leaves in a reset cycle
  assign m_axis_tvalid = out_valid && rst_n;
  assign m_axis_tdata  = out_data;
  assign m_axis_tkeep  = out_keep;
  assign m_axis_tlast  = out_last;

  // port 8 counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_ev <= '0;
    end else begin
      cnt_ev <= '0;
      if (rx_out_valid && rx_out.eop) begin
        case (rx_out.status.err)
          RX_OK: begin
            cnt_ev.inc[CNT_RX_FRAMES] <= 1'b1;
            cnt_ev.rx_bytes <= {1'b0, rx_out.status.length} + COUNT_W'(FCS_BYTES);
          end
          RX_RUNT: cnt_ev.inc[CNT_RX_RUNT] <= 1'b1;
          RX_OVERSIZE: cnt_ev.inc[CNT_RX_OVERSIZE] <= 1'b1;
          default: ;
        endcase
      end
      if (stage_runt_only[RX_DELAY-1]) begin
        cnt_ev.inc[CNT_RX_RUNT] <= 1'b1;
      end
      if (tx_done) begin
        cnt_ev.inc[CNT_TX_FRAMES] <= 1'b1;
        cnt_ev.tx_bytes <= {1'b0, tx_length} + COUNT_W'(FCS_BYTES);
      end
    end
  end

endmodule
