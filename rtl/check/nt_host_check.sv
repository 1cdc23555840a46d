module nt_host_check
  import nt_pkg::*;
#(
    parameter int RX_DELAY = 3
) (
    input logic            clk,
    input logic            rst_n,
    input logic            init_done,
    input logic            s_axis_tvalid,
    input logic            s_axis_tready,
    input logic     [63:0] s_axis_tdata,
    input logic     [ 7:0] s_axis_tkeep,
    input logic            s_axis_tlast,
    input logic            m_axis_tvalid,
    input logic            m_axis_tready,
    input logic     [63:0] m_axis_tdata,
    input logic     [ 7:0] m_axis_tkeep,
    input logic            m_axis_tlast,
    input logic            rx_valid,
    input logic            rx_eop,
    input logic            tx_valid,
    input logic            tx_ready,
    input logic            tx_sop,
    input tx_meta_t        tx_meta
);

  localparam int PREFIX_WORDS = 2;

  function automatic logic keep_ok(input logic [7:0] keep, input logic last);
    return last ? (keep != '0 && (keep & (keep + 8'd1)) == '0) : (keep == '1);
  endfunction

  // words of the current host transfer, saturating past the prefix
  logic [1:0] in_words;
  logic       in_accept;
  logic       frame_tlast;

  assign in_accept   = s_axis_tvalid && s_axis_tready;
  assign frame_tlast = in_accept && s_axis_tlast && in_words == 2'(PREFIX_WORDS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_words <= '0;
    end else if (in_accept) begin
      in_words <= s_axis_tlast ? '0 : (in_words == 2'(PREFIX_WORDS) ? in_words : in_words + 1'b1);
    end
  end

  // reset and initialization
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !m_axis_tvalid)
  else $error("host port active during reset");

  no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> $past(init_done))
  else $error("s_axis_tready before initialization ended");

  // host side of s_axis
  s_axis_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid
      && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ))
  else $error("s_axis word changed before it was accepted");

  s_axis_keep :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid |-> keep_ok(
      s_axis_tkeep, s_axis_tlast
  ))
  else $error("s_axis tkeep %b with tlast %b", s_axis_tkeep, s_axis_tlast);

  // m_axis
  m_axis_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid
      && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ))
  else $error("m_axis word changed before it was accepted");

  m_axis_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> keep_ok(
      m_axis_tkeep, m_axis_tlast
  ))
  else $error("m_axis tkeep %b with tlast %b", m_axis_tkeep, m_axis_tlast);

  // receive channel timing
  eop_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) frame_tlast |-> ##RX_DELAY rx_valid && rx_eop)
  else $error("no eop beat %0d cycles after tlast", RX_DELAY);

  eop_only_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_eop |-> $past(
      frame_tlast, RX_DELAY
  ))
  else $error("eop beat without tlast %0d cycles before", RX_DELAY);

  // transmit stream from the egress block
  tx_sop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_sop && !tx_ready |=> tx_valid && tx_sop && $stable(
      tx_meta
  ))
  else $error("tx sop beat or meta changed before it was taken");

endmodule
