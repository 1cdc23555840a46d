package nt_mac_pkg;

  import nt_mm_pkg::*;

  // cycles from a time on nt_time_if to the same time plus a port offset
  localparam int STAMP_LATENCY = 2;

  // fault ordered sets end after this many cycles without one
  localparam int FAULT_HOLD_CYCLES = 128;

  // nominal inter-frame gap in bytes, terminate included
  localparam int IFG_BYTES = 12;

  // shortest frame sent, FCS excluded
  localparam int MIN_PAYLOAD_BYTES = 60;

  localparam logic [63:0] IDLE_WORD = {8{CHAR_IDLE}};
  localparam logic [63:0] REMOTE_FAULT_WORD = {2{SEQ_REMOTE_FAULT, 8'h00, 8'h00, CHAR_SEQUENCE}};
  localparam logic [7:0] REMOTE_FAULT_CTRL = 8'h11;
  localparam logic [63:0] PREAMBLE_WORD = {SFD, {6{PREAMBLE_BYTE}}, CHAR_START};

  // line pacing shared by the two transmit MACs of a port
  typedef struct packed {
    logic       load;
    logic [1:0] wait_cycles;
    logic       start_half;
    logic [1:0] deficit;
  } tx_pace_t;

endpackage
