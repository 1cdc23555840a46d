package nt_mm_pkg;

  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD = 8'hD5;

  // start mPacket delimiters
  localparam logic [7:0] SMD_E = 8'hD5;
  localparam logic [7:0] SMD_V = 8'h07;
  localparam logic [7:0] SMD_R = 8'h19;
  localparam logic [7:0] SMD_S0 = 8'hE6;
  localparam logic [7:0] SMD_S1 = 8'h4C;
  localparam logic [7:0] SMD_S2 = 8'h7F;
  localparam logic [7:0] SMD_S3 = 8'hB3;
  localparam logic [7:0] SMD_C0 = 8'h61;
  localparam logic [7:0] SMD_C1 = 8'h52;
  localparam logic [7:0] SMD_C2 = 8'h9E;
  localparam logic [7:0] SMD_C3 = 8'h2A;

  // fragment counts
  localparam logic [7:0] FRAG_COUNT_0 = 8'hE6;
  localparam logic [7:0] FRAG_COUNT_1 = 8'h4C;
  localparam logic [7:0] FRAG_COUNT_2 = 8'h7F;
  localparam logic [7:0] FRAG_COUNT_3 = 8'hB3;

  // The mCRC is the FCS with its x^15 to x^0 terms inverted. Those are the last two bytes sent,
  // so the high half of the FCS as held here, low byte first.
  localparam logic [31:0] MCRC_XOR = 32'hFFFF_0000;

  // 25GMII control characters
  localparam logic [7:0] CHAR_IDLE = 8'h07;
  localparam logic [7:0] CHAR_START = 8'hFB;
  localparam logic [7:0] CHAR_TERMINATE = 8'hFD;
  localparam logic [7:0] CHAR_ERROR = 8'hFE;
  localparam logic [7:0] CHAR_SEQUENCE = 8'h9C;
  localparam logic [7:0] SEQ_LOCAL_FAULT = 8'h01;
  localparam logic [7:0] SEQ_REMOTE_FAULT = 8'h02;

  function automatic logic [7:0] smd_start(input logic [1:0] count);
    case (count)
      2'd0: return SMD_S0;
      2'd1: return SMD_S1;
      2'd2: return SMD_S2;
      default: return SMD_S3;
    endcase
  endfunction

  function automatic logic [7:0] smd_continue(input logic [1:0] count);
    case (count)
      2'd0: return SMD_C0;
      2'd1: return SMD_C1;
      2'd2: return SMD_C2;
      default: return SMD_C3;
    endcase
  endfunction

  function automatic logic [7:0] frag_count_code(input logic [1:0] count);
    case (count)
      2'd0: return FRAG_COUNT_0;
      2'd1: return FRAG_COUNT_1;
      2'd2: return FRAG_COUNT_2;
      default: return FRAG_COUNT_3;
    endcase
  endfunction

  // verify status as read in MM_STATUS
  typedef enum logic [2:0] {
    VERIFY_DISABLED  = 3'd0,
    VERIFY_INITIAL   = 3'd1,
    VERIFY_VERIFYING = 3'd2,
    VERIFY_SUCCEEDED = 3'd3,
    VERIFY_FAILED    = 3'd4
  } verify_status_e;

  // attempts before verification fails
  localparam int VERIFY_LIMIT = 3;

  // verify timer units: one millisecond, or 1,024 cycles for tests
  localparam int VERIFY_MS_CYCLES = 390_625;
  localparam int VERIFY_FAST_CYCLES = 1_024;

  // verify and respond mPackets carry this many zero bytes before the mCRC
  localparam int CONTROL_BYTES = 60;

  typedef enum logic [2:0] {
    SMD_KIND_EXPRESS,
    SMD_KIND_START,
    SMD_KIND_CONTINUE,
    SMD_KIND_VERIFY,
    SMD_KIND_RESPOND,
    SMD_KIND_UNKNOWN
  } smd_kind_e;

  typedef struct packed {
    smd_kind_e  kind;
    logic [1:0] frame_count;
    logic       fragment_valid;
    logic [1:0] fragment_count;
  } smd_t;

  // preamble bytes 6 and 7: 0x55 and the SMD, or SMD-C and the fragment count
  function automatic smd_t smd_decode(input logic [7:0] byte6, input logic [7:0] byte7);
    smd_t smd;
    smd = '{
        kind: SMD_KIND_UNKNOWN,
        frame_count: 2'd0,
        fragment_valid: 1'b0,
        fragment_count: 2'd0
    };
    if (byte6 == PREAMBLE_BYTE) begin
      case (byte7)
        SFD:   smd.kind = SMD_KIND_EXPRESS;
        SMD_V: smd.kind = SMD_KIND_VERIFY;
        SMD_R: smd.kind = SMD_KIND_RESPOND;
        default: begin
          for (int count = 0; count < 4; count++) begin
            if (byte7 == smd_start(2'(count))) begin
              smd.kind = SMD_KIND_START;
              smd.frame_count = 2'(count);
            end
          end
        end
      endcase
    end else begin
      for (int count = 0; count < 4; count++) begin
        if (byte6 == smd_continue(2'(count))) begin
          smd.kind = SMD_KIND_CONTINUE;
          smd.frame_count = 2'(count);
        end
        if (byte7 == frag_count_code(2'(count))) begin
          smd.fragment_valid = 1'b1;
          smd.fragment_count = 2'(count);
        end
      end
    end
    return smd;
  endfunction

  // mCRC of a verify or respond mPacket, worked out at elaboration
  function automatic logic [31:0] control_mcrc();
    logic [31:0] crc;
    crc = '1;
    for (int bit_index = 0; bit_index < 8 * CONTROL_BYTES; bit_index++) begin
      crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc ^ MCRC_XOR;
  endfunction

  localparam logic [31:0] CONTROL_MCRC = control_mcrc();

  // preemptable transmit state a port gives its egress scheduler, registered at the port
  typedef struct packed {
    logic       active;
    logic [1:0] add_frag_size;
    logic       sending;
    logic       whole;
    logic       hold;
  } preempt_state_t;

endpackage
