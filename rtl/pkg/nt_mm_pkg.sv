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

  // mCRC is the FCS of the fragment with its last 16 bits inverted
  localparam logic [31:0] MCRC_XOR = 32'h0000_FFFF;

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

endpackage
