module nt_parser
  import nt_pkg::*;
#(
    parameter logic [15:0] ECPRI_UDP_PORT = 16'hAEFE
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          valid,
    input  logic          sop,
    input  logic          eop,
    input  logic   [63:0] data,
    input  logic   [ 7:0] keep,
    output logic          result_valid,
    output parse_t        result
);

  localparam int OFFSET_W = LEN_W + 1;
  localparam int BEAT_W = OFFSET_W - 3;
  localparam int WINDOW_BYTES = 2 * WORD_BYTES;
  localparam int IPV6_EXT_LIMIT = 4;
  localparam int EXT_COUNT_W = $clog2(IPV6_EXT_LIMIT + 1);
  localparam int PTP_HEADER_BYTES = 34;

  localparam logic [15:0] ETH_TYPE_CTAG = 16'h8100;
  localparam logic [15:0] ETH_TYPE_STAG = 16'h88A8;
  localparam logic [15:0] ETH_TYPE_RTAG = 16'hF1C1;
  localparam logic [15:0] ETH_TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_TYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] ETH_TYPE_PTP = 16'h88F7;
  localparam logic [15:0] ETH_TYPE_ECPRI = 16'hAEFE;
  localparam logic [15:0] UDP_PORT_PTP_EVENT = 16'd319;
  localparam logic [15:0] UDP_PORT_PTP_GENERAL = 16'd320;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [7:0] IP6_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] IP6_ROUTING = 8'd43;
  localparam logic [7:0] IP6_FRAGMENT = 8'd44;
  localparam logic [7:0] IP6_DEST_OPTIONS = 8'd60;
  localparam logic [47:0] LINK_LOCAL_PREFIX = 48'h0180_C200_0000;

  // header capture units: five for the IP header, one walking the headers behind it
  localparam int L3_UNITS = 5;
  localparam int UNIT_CURSOR = L3_UNITS;
  localparam int NUM_UNITS = L3_UNITS + 1;

  typedef enum logic [2:0] {
    L2_BEAT1,
    L2_BEAT2_TAG,
    L2_BEAT2_RTAG,
    L2_BEAT3_RTAG,
    L2_DONE
  } l2_state_e;

  typedef enum logic [1:0] {
    L3_NONE,
    L3_IPV4,
    L3_IPV6
  } l3_kind_e;

  typedef enum logic [1:0] {
    CURSOR_EXT,
    CURSOR_UDP,
    CURSOR_PTP,
    CURSOR_PTP_TAIL
  } cursor_kind_e;

  typedef logic [WORD_BYTES-1:0][7:0] bytes_t;

  function automatic logic is_ipv6_ext(input logic [7:0] next_header);
    return next_header inside {IP6_HOP_BY_HOP, IP6_ROUTING, IP6_FRAGMENT, IP6_DEST_OPTIONS};
  endfunction

  // network order: the first byte on the wire lands in the top bits
  function automatic logic [63:0] wire_order(input bytes_t field);
    return {field[0], field[1], field[2], field[3], field[4], field[5], field[6], field[7]};
  endfunction

  function automatic logic is_tpid(input logic [15:0] ethertype);
    return ethertype == ETH_TYPE_CTAG || ethertype == ETH_TYPE_STAG;
  endfunction

  // stream position and window
  logic [BEAT_W-1:0] beat;
  logic [63:0] prev_data;
  logic frame_done;
  logic beat_valid;
  bytes_t current;
  logic [WINDOW_BYTES-1:0][7:0] window;

  assign beat_valid = valid && !sop;
  assign current = data;
  assign window = {data, prev_data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      frame_done <= 1'b0;
    end else begin
      frame_done <= valid && eop;
      if (valid && sop) begin
        beat <= BEAT_W'(1);
      end else if (valid && beat != '1) begin
        beat <= beat + BEAT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      prev_data <= data;
    end
  end

  // capture units
  logic [NUM_UNITS-1:0] unit_arm;
  logic [NUM_UNITS-1:0][OFFSET_W-1:0] unit_offset;
  logic [NUM_UNITS-1:0][OFFSET_W-1:0] unit_last;
  logic [NUM_UNITS-1:0] unit_cancel;
  logic [NUM_UNITS-1:0] unit_armed;
  logic [NUM_UNITS-1:0] unit_hit;
  bytes_t [NUM_UNITS-1:0] unit_field;
  logic unit_clear;

  assign unit_clear = valid && sop;

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    nt_parser_capture #(
        .OFFSET_W(OFFSET_W)
    ) u_capture (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (unit_clear),
        .arm       (unit_arm[u]),
        .arm_offset(unit_offset[u]),
        .arm_last  (unit_last[u]),
        .cancel    (unit_cancel[u]),
        .step      (beat_valid),
        .beat      (beat),
        .window    (window),
        .keep      (keep),
        .armed     (unit_armed[u]),
        .hit       (unit_hit[u]),
        .field     (unit_field[u])
    );
  end

  // frame state
  parse_t parse_q;
  parse_t parse_upd;
  parse_t parse_d;
  l2_state_e l2_state;
  l2_state_e l2_state_d;
  l3_kind_e l3_kind;
  l3_kind_e l3_kind_d;
  logic [OFFSET_W-1:0] l3_offset;
  logic [OFFSET_W-1:0] l3_offset_d;
  logic [3:0] ipv4_ihl;
  logic ipv4_first_fragment;
  logic ipv4_ok;
  cursor_kind_e cursor_kind;
  cursor_kind_e cursor_kind_d;
  logic [OFFSET_W-1:0] cursor_offset;
  logic [EXT_COUNT_W-1:0] ext_count;
  logic [EXT_COUNT_W-1:0] ext_count_d;
  logic [7:0] ext_type;
  logic [7:0] ext_type_d;
  logic [15:0] trailer_message_length;
  logic [15:0] trailer_message_length_d;

  // layer 2, at fixed offsets of beats 0 to 3
  logic l2_decide;
  logic [OFFSET_W-1:0] l2_l3_offset;
  logic [15:0] l2_ethertype;
  parse_t l2_fields;

  always_comb begin
    l2_state_d = l2_state;
    l2_decide = 1'b0;
    l2_l3_offset = '0;
    l2_ethertype = '0;
    l2_fields = parse_q;

    if (valid && sop) begin
      l2_fields = '0;
      l2_fields.da = {current[0], current[1], current[2], current[3], current[4], current[5]};
      l2_fields.sa[47:32] = {current[6], current[7]};
      l2_fields.link_local = (l2_fields.da[47:4] == LINK_LOCAL_PREFIX[47:4]);
      l2_state_d = L2_BEAT1;
    end else if (beat_valid) begin
      case (l2_state)
        L2_BEAT1: begin
          if (keep[3]) begin
            l2_fields.sa[31:0] = {current[0], current[1], current[2], current[3]};
          end
          if (keep[5]) begin
            if (is_tpid({current[4], current[5]})) begin
              if (keep[7]) begin
                l2_fields.tag_count = 2'd1;
                l2_fields.ctag = ({current[4], current[5]} == ETH_TYPE_CTAG);
                l2_fields.stag = ({current[4], current[5]} == ETH_TYPE_STAG);
                l2_fields.pcp = current[6][7:5];
                l2_fields.dei = current[6][4];
                l2_fields.vid = {current[6][3:0], current[7]};
                l2_state_d = L2_BEAT2_TAG;
              end
            end else if ({current[4], current[5]} == ETH_TYPE_RTAG) begin
              l2_fields.rtag = 1'b1;
              l2_state_d = L2_BEAT2_RTAG;
            end else begin
              l2_decide = 1'b1;
              l2_ethertype = {current[4], current[5]};
              l2_l3_offset = OFFSET_W'(14);
            end
          end
        end

        L2_BEAT2_TAG: begin
          if (keep[1]) begin
            if ({current[0], current[1]} == ETH_TYPE_CTAG) begin
              if (keep[5]) begin
                l2_fields.tag_count = 2'd2;
                l2_fields.inner_vid = {current[2][3:0], current[3]};
                if ({current[4], current[5]} == ETH_TYPE_RTAG) begin
                  l2_fields.rtag = 1'b1;
                  l2_state_d = L2_BEAT3_RTAG;
                end else begin
                  l2_decide = 1'b1;
                  l2_ethertype = {current[4], current[5]};
                  l2_l3_offset = OFFSET_W'(22);
                end
              end
            end else if ({current[0], current[1]} == ETH_TYPE_RTAG) begin
              l2_fields.rtag = 1'b1;
              if (keep[7]) begin
                l2_fields.rtag_seq = {current[4], current[5]};
                l2_decide = 1'b1;
                l2_ethertype = {current[6], current[7]};
                l2_l3_offset = OFFSET_W'(24);
              end
            end else begin
              l2_decide = 1'b1;
              l2_ethertype = {current[0], current[1]};
              l2_l3_offset = OFFSET_W'(18);
            end
          end
        end

        L2_BEAT2_RTAG: begin
          if (keep[3]) begin
            l2_fields.rtag_seq = {current[0], current[1]};
            l2_decide = 1'b1;
            l2_ethertype = {current[2], current[3]};
            l2_l3_offset = OFFSET_W'(20);
          end
        end

        L2_BEAT3_RTAG: begin
          if (keep[3]) begin
            l2_fields.rtag_seq = {current[0], current[1]};
            l2_decide = 1'b1;
            l2_ethertype = {current[2], current[3]};
            l2_l3_offset = OFFSET_W'(28);
          end
        end

        default: ;
      endcase

      if (l2_decide) begin
        l2_state_d = L2_DONE;
        l2_fields.ethertype = l2_ethertype;
        l2_fields.ecpri = (l2_ethertype == ETH_TYPE_ECPRI);
        l2_fields.ptp = (l2_ethertype == ETH_TYPE_PTP);
      end
    end
  end

  // IP header fields

  // total length, identification and the last byte of the cursor's field are never read
  /* verilator lint_off UNUSEDSIGNAL */
  bytes_t ip_head;
  bytes_t cursor_field;
  /* verilator lint_on UNUSEDSIGNAL */
  bytes_t ip_word1;
  bytes_t ip_word2;
  bytes_t ip_word3;
  bytes_t ip_word4;
  logic   ipv4_ok_now;
  logic   ipv6_ok_now;
  logic   ipv4_decide;
  logic   ipv6_decide;

  assign ip_head = unit_field[0];
  assign ip_word1 = unit_field[1];
  assign ip_word2 = unit_field[2];
  assign ip_word3 = unit_field[3];
  assign ip_word4 = unit_field[4];

  // the first IPv4 unit always fires a beat before the second, which reads its registers
  assign ipv4_ok_now = (ip_head[0][7:4] == 4'd4 && ip_head[0][3:0] >= 4'd5);
  assign ipv6_ok_now = (ip_head[0][7:4] == 4'd6);

  assign ipv4_decide = (l3_kind == L3_IPV4) && unit_hit[1] && ipv4_ok;
  assign ipv6_decide = (l3_kind == L3_IPV6) && unit_hit[0] && ipv6_ok_now;

  // cursor header fields
  logic cursor_hit;
  logic [OFFSET_W-1:0] ext_span;
  logic ext_later_fragment;

  assign cursor_field = unit_field[UNIT_CURSOR];
  assign cursor_hit = unit_hit[UNIT_CURSOR];
  // the extension length less its first eight octets, so that the cursor's next first and last
  // octets are each one sum with a constant
  assign ext_span = (ext_type == IP6_FRAGMENT) ? '0 : OFFSET_W'({cursor_field[1], 3'b000});
  assign ext_later_fragment = (ext_type == IP6_FRAGMENT)
      && ({cursor_field[2], cursor_field[3][7:3]} != '0);

  always_comb begin
    parse_upd = parse_q;
    unit_arm = '0;
    unit_offset = '0;
    unit_last = '0;
    unit_cancel = '0;
    l3_kind_d = l3_kind;
    l3_offset_d = l3_offset;
    cursor_kind_d = cursor_kind;
    ext_count_d = ext_count;
    ext_type_d = ext_type;
    trailer_message_length_d = trailer_message_length;

    // layer 3 start
    if (l2_decide) begin
      l3_offset_d = l2_l3_offset;
      l3_kind_d   = L3_NONE;
      case (l2_ethertype)
        ETH_TYPE_IPV4: begin
          l3_kind_d = L3_IPV4;
          unit_arm[2:0] = '1;
          unit_offset[0] = l2_l3_offset;
          unit_offset[1] = l2_l3_offset + OFFSET_W'(8);
          unit_offset[2] = l2_l3_offset + OFFSET_W'(16);
          unit_last[0] = l2_l3_offset + OFFSET_W'(7);
          unit_last[1] = l2_l3_offset + OFFSET_W'(15);
          unit_last[2] = l2_l3_offset + OFFSET_W'(19);
        end
        ETH_TYPE_IPV6: begin
          l3_kind_d = L3_IPV6;
          unit_arm[L3_UNITS-1:0] = '1;
          for (int u = 0; u < L3_UNITS; u++) begin
            unit_offset[u] = l2_l3_offset + OFFSET_W'(8 * u);
            unit_last[u] = l2_l3_offset + OFFSET_W'(8 * u + 7);
          end
        end
        ETH_TYPE_PTP: begin
          parse_upd.ptp_offset = l2_l3_offset[LEN_W-1:0];
          cursor_kind_d = CURSOR_PTP;
          unit_arm[UNIT_CURSOR] = 1'b1;
          unit_offset[UNIT_CURSOR] = l2_l3_offset;
          unit_last[UNIT_CURSOR] = l2_l3_offset + OFFSET_W'(7);
        end
        default: ;
      endcase
    end

    // IPv4 header
    if (l3_kind == L3_IPV4) begin
      if (unit_hit[0]) begin
        if (ipv4_ok_now) begin
          parse_upd.ipv4 = 1'b1;
          parse_upd.dscp = ip_head[1][7:2];
        end else begin
          unit_cancel[2:1] = '1;
        end
      end
      if (ipv4_decide) begin
        parse_upd.ip_proto = ip_word1[1];
        parse_upd.ip_src   = {96'h0, ip_word1[4], ip_word1[5], ip_word1[6], ip_word1[7]};
        if (ipv4_first_fragment && ip_word1[1] == IP_PROTO_UDP) begin
          parse_upd.udp = 1'b1;
          cursor_kind_d = CURSOR_UDP;
          unit_arm[UNIT_CURSOR] = 1'b1;
          unit_offset[UNIT_CURSOR] = l3_offset + OFFSET_W'({ipv4_ihl, 2'b00});
          unit_last[UNIT_CURSOR] = l3_offset + OFFSET_W'({ipv4_ihl, 2'b00}) + OFFSET_W'(7);
        end
      end
      if (unit_hit[2] && ipv4_ok) begin
        parse_upd.ip_dst = {96'h0, ip_word2[0], ip_word2[1], ip_word2[2], ip_word2[3]};
      end
    end

    // IPv6 header
    if (l3_kind == L3_IPV6) begin
      if (unit_hit[0] && !ipv6_ok_now) begin
        unit_cancel[L3_UNITS-1:1] = '1;
      end
      if (ipv6_decide) begin
        parse_upd.ipv6 = 1'b1;
        parse_upd.dscp = {ip_head[0][3:0], ip_head[1][7:6]};
        parse_upd.ip_proto = ip_head[6];
        if (is_ipv6_ext(ip_head[6])) begin
          cursor_kind_d = CURSOR_EXT;
          ext_count_d = '0;
          ext_type_d = ip_head[6];
          unit_arm[UNIT_CURSOR] = 1'b1;
        end else if (ip_head[6] == IP_PROTO_UDP) begin
          parse_upd.udp = 1'b1;
          cursor_kind_d = CURSOR_UDP;
          unit_arm[UNIT_CURSOR] = 1'b1;
        end
        unit_offset[UNIT_CURSOR] = l3_offset + OFFSET_W'(40);
        unit_last[UNIT_CURSOR] = l3_offset + OFFSET_W'(47);
      end
      if (unit_hit[1]) begin
        parse_upd.ip_src[127:64] = wire_order(ip_word1);
      end
      if (unit_hit[2]) begin
        parse_upd.ip_src[63:0] = wire_order(ip_word2);
      end
      if (unit_hit[3]) begin
        parse_upd.ip_dst[127:64] = wire_order(ip_word3);
      end
      if (unit_hit[4]) begin
        parse_upd.ip_dst[63:0] = wire_order(ip_word4);
      end
    end

    // headers behind the IP header, one at a time
    if (cursor_hit) begin
      case (cursor_kind)
        CURSOR_EXT: begin
          parse_upd.ip_proto = cursor_field[0];
          unit_offset[UNIT_CURSOR] = cursor_offset + ext_span + OFFSET_W'(8);
          unit_last[UNIT_CURSOR] = cursor_offset + ext_span + OFFSET_W'(15);
          if (!ext_later_fragment) begin
            if (is_ipv6_ext(cursor_field[0])) begin
              if (ext_count != EXT_COUNT_W'(IPV6_EXT_LIMIT - 1)) begin
                ext_count_d = ext_count + EXT_COUNT_W'(1);
                ext_type_d = cursor_field[0];
                unit_arm[UNIT_CURSOR] = 1'b1;
              end
            end else if (cursor_field[0] == IP_PROTO_UDP) begin
              parse_upd.udp = 1'b1;
              cursor_kind_d = CURSOR_UDP;
              unit_arm[UNIT_CURSOR] = 1'b1;
            end
          end
        end

        CURSOR_UDP: begin
          parse_upd.l4_sport = {cursor_field[0], cursor_field[1]};
          parse_upd.l4_dport = {cursor_field[2], cursor_field[3]};
          trailer_message_length_d = {cursor_field[4], cursor_field[5]} - 16'd10;
          if (parse_upd.l4_dport == ECPRI_UDP_PORT) begin
            parse_upd.ecpri = 1'b1;
          end
          if (parse_upd.l4_dport == UDP_PORT_PTP_EVENT
              || parse_upd.l4_dport == UDP_PORT_PTP_GENERAL) begin
            parse_upd.ptp = 1'b1;
            parse_upd.ptp_udp = 1'b1;
            parse_upd.ptp_offset = LEN_W'(cursor_offset + OFFSET_W'(8));
            cursor_kind_d = CURSOR_PTP;
            unit_arm[UNIT_CURSOR] = 1'b1;
            unit_offset[UNIT_CURSOR] = cursor_offset + OFFSET_W'(8);
            unit_last[UNIT_CURSOR] = cursor_offset + OFFSET_W'(15);
          end
        end

        CURSOR_PTP: begin
          parse_upd.ptp_msg_type = cursor_field[0][3:0];
          parse_upd.ptp_two_step = cursor_field[6][1];
          parse_upd.ptp_trailer = parse_q.ptp_udp
              && ({cursor_field[2], cursor_field[3]} == trailer_message_length);

          // the rest of the common header must arrive too
          cursor_kind_d = CURSOR_PTP_TAIL;
          unit_arm[UNIT_CURSOR] = 1'b1;
          unit_offset[UNIT_CURSOR] = cursor_offset + OFFSET_W'(PTP_HEADER_BYTES - 1);
          unit_last[UNIT_CURSOR] = cursor_offset + OFFSET_W'(PTP_HEADER_BYTES - 1);
        end

        default: ;
      endcase
    end
  end

  // frame result, read one cycle after the eop beat from state alone
  assign result_valid = frame_done;

  always_comb begin
    result = parse_q;
    result.truncated = (l2_state != L2_DONE) || (|unit_armed);
  end

  // layer 2 and the later headers write disjoint fields
  always_comb begin
    if (valid && sop) begin
      parse_d = l2_fields;
    end else begin
      parse_d = parse_upd;
      parse_d.sa = l2_fields.sa;
      parse_d.tag_count = l2_fields.tag_count;
      parse_d.stag = l2_fields.stag;
      parse_d.ctag = l2_fields.ctag;
      parse_d.pcp = l2_fields.pcp;
      parse_d.dei = l2_fields.dei;
      parse_d.vid = l2_fields.vid;
      parse_d.inner_vid = l2_fields.inner_vid;
      parse_d.rtag = l2_fields.rtag;
      parse_d.rtag_seq = l2_fields.rtag_seq;
      parse_d.ethertype = l2_fields.ethertype;
      if (l2_decide) begin
        parse_d.ecpri = l2_fields.ecpri;
        parse_d.ptp   = l2_fields.ptp;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l2_state <= L2_DONE;
      l3_kind <= L3_NONE;
      cursor_kind <= CURSOR_EXT;
      ext_count <= '0;
      ext_type <= '0;
      ipv4_ihl <= '0;
      ipv4_ok <= 1'b0;
      ipv4_first_fragment <= 1'b0;
      parse_q <= '0;
    end else begin
      l2_state <= l2_state_d;
      l3_kind <= (valid && sop) ? L3_NONE : l3_kind_d;
      cursor_kind <= cursor_kind_d;
      ext_count <= ext_count_d;
      ext_type <= ext_type_d;
      if (unit_hit[0]) begin
        ipv4_ihl <= ip_head[0][3:0];
        ipv4_ok <= ipv4_ok_now;
        ipv4_first_fragment <= ({ip_head[6][4:0], ip_head[7]} == '0);
      end
      parse_q <= parse_d;
    end
  end

  always_ff @(posedge clk) begin
    l3_offset <= l3_offset_d;
    trailer_message_length <= trailer_message_length_d;
    if (unit_arm[UNIT_CURSOR]) begin
      cursor_offset <= unit_offset[UNIT_CURSOR];
    end
  end

endmodule
