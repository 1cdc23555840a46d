package nt_pkg;

  // build-independent maxima; the top's parameters select the used part
  localparam int MAX_PORTS = 8;
  localparam int HOST_PORT = 8;
  localparam int MAX_DEST = MAX_PORTS + 1;
  localparam int PORT_W = 4;
  localparam int MAX_CHANNELS = 2 * MAX_PORTS + 1;
  localparam int CHANNEL_W = 5;
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_W = 3;

  // shared buffer
  localparam int CELL_BYTES = 32;
  localparam int CELL_BITS = 8 * CELL_BYTES;
  localparam int TOTAL_CELLS = 65536;
  localparam int MAX_BANKS = 4;
  localparam int BANK_W = 2;
  localparam int CELL_W = 15;
  localparam int CELL_COUNT_W = 17;
  localparam int FRAME_CELLS_W = 7;

  // frames
  localparam int WORD_BYTES = 8;
  localparam int LEN_W = 12;
  localparam int MIN_FRAME = 64;
  localparam int MAX_FRAME_LIMIT = 2048;
  localparam int DEFAULT_MAX_FRAME = 2000;
  localparam int FCS_BYTES = 4;

  // egress
  localparam int DESC_PER_PORT = 2048;
  localparam int DESC_W = 11;

  // tables
  localparam int VID_W = 12;
  localparam int NUM_VLANS = 4096;
  localparam int FDB_SETS = 2048;
  localparam int FDB_WAYS = 4;
  localparam int STREAM_W = 13;
  localparam int FILTER_W = 10;
  localparam int GATE_W = 8;
  localparam int METER_W = 12;
  localparam int FRER_W = 9;
  localparam int FILTER_COUNT = 1024;
  localparam int GATE_COUNT = 256;
  localparam int FRER_COUNT = 512;
  localparam int SEQ_NUM_W = 16;
  localparam int IPV_W = 3;

  // rows of a RAM tile, which a post-reset clear writes in every tile at once
  localparam int RAM_TILE_DEPTH = 128;

  // fixed latencies of the specification
  localparam int RX_EOP_LATENCY = 3;
  localparam int RX_REQ_LATENCY = 5;
  localparam int PIPE_LATENCY = 16;
  localparam int ARB_AGE_LIMIT = 16;
  localparam int ADMIT_LATENCY = 2;
  localparam int BANK_READ_LATENCY = 2;
  localparam int ARRIVAL_W = 8;

  // table commands
  localparam int TBL_DATA_WORDS = 8;

  typedef logic [MAX_DEST-1:0] port_mask_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [47:0] mac_addr_t;
  typedef logic [VID_W-1:0] vid_t;
  typedef logic [CLASS_W-1:0] tclass_t;

  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
  } ptp_time_t;

  // elapsed nanoseconds at the trimmed rate, which time sets and adjustments never change
  typedef struct packed {
    logic [31:0] ns;
    logic [15:0] frac;
  } elapsed_t;

  // cycles from a transmit MAC's start decision to its start character on the line
  localparam int ELAPSED_LEAD = 4;

  // time increment at reset, 2.56 ns, in units of 2^-32 ns
  localparam logic [39:0] TIME_INC_RESET_UNITS = 40'h2_8F5C_28F6;

  // what a consumer of the time sees in one cycle
  typedef struct packed {
    ptp_time_t  now;
    logic       jump;
    logic [8:0] step_ns;
    elapsed_t   elapsed;
    elapsed_t   elapsed_ahead;
  } time_view_t;

  typedef enum logic [2:0] {
    RX_OK        = 3'd0,
    RX_FCS       = 3'd1,
    RX_RUNT      = 3'd2,
    RX_OVERSIZE  = 3'd3,
    RX_CODE      = 3'd4,
    RX_PREAMBLE  = 3'd5,
    RX_TRUNCATED = 3'd6,
    RX_ABORT     = 3'd7
  } rx_err_e;

  typedef struct packed {
    rx_err_e        err;
    logic [LEN_W-1:0] length;
  } rx_status_t;

  typedef struct packed {
    port_mask_t  directed;
    logic        ts_request;
    logic [7:0]  ts_tag;
    logic        class_valid;
    tclass_t     tclass;
  } host_hdr_t;

  typedef struct packed {
    mac_addr_t    da;
    mac_addr_t    sa;
    logic [1:0]   tag_count;
    logic         stag;
    logic         ctag;
    logic [2:0]   pcp;
    logic         dei;
    vid_t         vid;
    vid_t         inner_vid;
    logic [15:0]  ethertype;
    logic         rtag;
    logic [15:0]  rtag_seq;
    logic         ipv4;
    logic         ipv6;
    logic [127:0] ip_src;
    logic [127:0] ip_dst;
    logic [5:0]   dscp;
    logic [7:0]   ip_proto;
    logic         udp;
    logic [15:0]  l4_sport;
    logic [15:0]  l4_dport;
    logic         ecpri;
    logic         ptp;
    logic         ptp_udp;
    logic [3:0]   ptp_msg_type;
    logic         ptp_two_step;
    logic [LEN_W-1:0] ptp_offset;
    logic         ptp_trailer;
    logic         link_local;
    logic         truncated;
  } parse_t;

  // what a stream table entry names
  typedef struct packed {
    logic [STREAM_W-1:0] handle;
    logic [FILTER_W-1:0] filter;
    logic                seqgen_valid;
    logic [FRER_W-1:0]   seqgen;
    logic                indiv_valid;
    logic [FRER_W-1:0]   indiv;
    logic                recovery_valid;
    logic [FRER_W-1:0]   recovery;
    port_mask_t          rtag_insert;
    port_mask_t          rtag_strip;
    port_mask_t          split;
  } stream_result_t;

  typedef struct packed {
    cell_t [MAX_BANKS-1:0]    first_cell;
    logic [BANK_W-1:0]        first_bank;
    logic [FRAME_CELLS_W-1:0] cells;
    logic                     nobuf;
  } frame_t;

  typedef struct packed {
    cell_t                index;
    logic [CELL_BITS-1:0] data;
    logic                 link_valid;
    cell_t                link_cell;
  } cell_write_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [PORT_W-1:0]    port;
    logic                 preemptable;
    logic [ARRIVAL_W-1:0] arrival;
    rx_status_t           status;
    frame_t               frame;
    ptp_time_t            ts;
    elapsed_t             elapsed;
    host_hdr_t            host;
    parse_t               parse;
  } ingress_req_t;

  typedef enum logic [3:0] {
    DROP_NONE      = 4'd0,
    DROP_RX_ERROR  = 4'd1,
    DROP_NO_BUFFER = 4'd2,
    DROP_VLAN      = 4'd3,
    DROP_NO_DEST   = 4'd4,
    DROP_ADMISSION = 4'd5,
    DROP_FILTER    = 4'd6,
    DROP_GATE      = 4'd7,
    DROP_METER     = 4'd8,
    DROP_FRER      = 4'd9,
    DROP_DISABLED  = 4'd10
  } drop_e;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic                 enqueue;
    logic [3:0]           copies;
    drop_e                reason;
  } verdict_t;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  typedef enum logic [3:0] {
    HOST_REASON_FORWARD    = 4'd0,
    HOST_REASON_PTP        = 4'd1,
    HOST_REASON_LINK_LOCAL = 4'd2,
    HOST_REASON_FDB        = 4'd3
  } host_reason_e;

  typedef struct packed {
    logic         no_edit;
    logic         tagged_in;
    logic         stag_in;
    vid_t         vid;
    logic [2:0]   pcp;
    logic         dei;
    port_mask_t   untagged;
    color_e       color;
    logic         rtag_in;
    port_mask_t   rtag_insert;
    port_mask_t   rtag_strip;
    logic [SEQ_NUM_W-1:0] seq_num;
    logic         ptp_event;
    logic         ptp_udp;
    logic         ptp_ipv6;
    logic [LEN_W-1:0] ptp_offset;
    logic         ptp_trailer;
    host_reason_e host_reason;
    logic         ts_request;
    logic [7:0]   ts_tag;
  } edit_t;

  // priority and DEI sent by a green or yellow frame, by the frame's own priority
  typedef struct packed {
    logic            yellow_enable;
    logic            green_enable;
    logic [7:0][3:0] yellow;
    logic [7:0][3:0] green;
  } remark_cfg_t;

  typedef struct packed {
    frame_t           frame;
    logic [LEN_W-1:0] length;
    logic [3:0]       copies;
    logic [PORT_W-1:0] src_port;
    ptp_time_t        ts;
    elapsed_t         elapsed;
    edit_t            edit;
  } desc_t;

  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic [LEN_W-1:0]  length;
    ptp_time_t         ingress_ts;
    elapsed_t          ingress_elapsed;
    edit_t             edit;
  } tx_meta_t;

  // per-port counters, in register order
  typedef enum logic [4:0] {
    CNT_RX_FRAMES       = 5'd0,
    CNT_RX_BYTES        = 5'd1,
    CNT_RX_FCS_ERR      = 5'd2,
    CNT_RX_RUNT         = 5'd3,
    CNT_RX_OVERSIZE     = 5'd4,
    CNT_RX_CODE_ERR     = 5'd5,
    CNT_RX_PREAMBLE     = 5'd6,
    CNT_TX_FRAMES       = 5'd7,
    CNT_TX_BYTES        = 5'd8,
    CNT_TX_UNDERRUN     = 5'd9,
    CNT_DROP_VLAN       = 5'd10,
    CNT_DROP_NO_BUFFER  = 5'd11,
    CNT_DROP_ADMISSION  = 5'd12,
    CNT_DROP_NO_DEST    = 5'd13,
    CNT_DROP_LINK       = 5'd14,
    CNT_HOST_TRAP       = 5'd15,
    CNT_DROP_FILTER     = 5'd16,
    CNT_DROP_GATE       = 5'd17,
    CNT_DROP_METER      = 5'd18,
    CNT_DROP_FRER       = 5'd19,
    CNT_MM_ASSEMBLY_ERR = 5'd20,
    CNT_MM_SMD_ERR      = 5'd21,
    CNT_MM_ASSEMBLY_OK  = 5'd22,
    CNT_MM_FRAG_RX      = 5'd23,
    CNT_MM_FRAG_TX      = 5'd24,
    CNT_MM_HOLD         = 5'd25,
    CNT_TX_OVERRUN      = 5'd26,
    CNT_TC_NO_UPDATE    = 5'd27
  } port_cnt_e;

  localparam int PORT_CNT_NUM = 32;

  typedef struct packed {
    logic [PORT_CNT_NUM-1:0] inc;
    logic [LEN_W:0]          rx_bytes;
    logic [LEN_W:0]          tx_bytes;
  } port_cnt_ev_t;

  // per-entity counter families: one event a cycle a family, one row of counters an entity
  localparam int FAMILY_CNT_NUM = 8;
  localparam int FAMILY_INDEX_W = 13;

  typedef enum logic [1:0] {
    FAMILY_FILTER   = 2'd0,
    FAMILY_METER    = 2'd1,
    FAMILY_RECOVERY = 2'd2,
    FAMILY_SEQGEN   = 2'd3
  } family_e;

  localparam int FAMILY_NUM = 4;

  // inc adds one to each counter named; a counter also named in add_bytes adds bytes instead
  typedef struct packed {
    logic                      valid;
    logic [FAMILY_INDEX_W-1:0] index;
    logic [FAMILY_CNT_NUM-1:0] inc;
    logic [FAMILY_CNT_NUM-1:0] add_bytes;
    logic [LEN_W:0]            bytes;
  } family_ev_t;

  // per-port configuration from the register file
  typedef struct packed {
    logic                  rx_enable;
    logic                  tx_enable;
    logic                  learn_enable;
    logic                  ingress_filter;
    logic [1:0]            accept_types;
    vid_t                  pvid;
    logic [2:0]            default_pcp;
    logic [LEN_W-1:0]      max_frame;
    logic [31:0]           rx_ts_offset;
    logic [31:0]           tx_ts_offset;
    logic [7:0][CLASS_W-1:0] pcp_to_class;
    logic                  trap_ptp;
    logic                  trap_link_local;
    logic [NUM_CLASSES-1:0] preemptable_classes;
    logic [CELL_COUNT_W-1:0] port_max_cells;
    logic [NUM_CLASSES-1:0][CELL_COUNT_W-1:0] class_min_cells;
    logic [NUM_CLASSES-1:0][CELL_COUNT_W-1:0] class_max_cells;
  } port_cfg_t;

  typedef struct packed {
    port_cfg_t [MAX_DEST-1:0] port;
    logic                     fdb_learn_enable;
    logic [31:0]              aging_period;
    logic                     aging_enable;
    logic [CELL_COUNT_W-1:0]  pool_cells;
    logic [CELL_COUNT_W-1:0]  headroom_cells;
  } cfg_t;

  // accept_types encoding
  localparam logic [1:0] ACCEPT_ALL = 2'd0;
  localparam logic [1:0] ACCEPT_TAGGED = 2'd1;
  localparam logic [1:0] ACCEPT_UNTAGGED = 2'd2;

  // table command identifiers and operations
  typedef enum logic [3:0] {
    TBL_FDB       = 4'd0,
    TBL_VLAN      = 4'd1,
    TBL_STREAM    = 4'd2,
    TBL_FILTER    = 4'd3,
    TBL_GATE      = 4'd4,
    TBL_GATE_LIST = 4'd5,
    TBL_METER     = 4'd6,
    TBL_SEQGEN    = 4'd7,
    TBL_RECOVERY  = 4'd8
  } tbl_id_e;

  typedef enum logic [2:0] {
    TBL_OP_READ   = 3'd0,
    TBL_OP_WRITE  = 3'd1,
    TBL_OP_ADD    = 3'd2,
    TBL_OP_DELETE = 3'd3,
    TBL_OP_LOOKUP = 3'd4,
    TBL_OP_FLUSH  = 3'd5
  } tbl_op_e;

  typedef enum logic [1:0] {
    TBL_OK        = 2'd0,
    TBL_NOT_FOUND = 2'd1,
    TBL_FULL      = 2'd2,
    TBL_BAD_ARG   = 2'd3
  } tbl_status_e;

  // a frame under 64 bytes never reaches the pipeline, whatever else is wrong with it
  function automatic logic makes_request(input rx_status_t status);
    return status.err != RX_RUNT && status.length >= LEN_W'(MIN_FRAME - FCS_BYTES);
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // cycles of a post-reset clear that writes one row of every tile a cycle
  function automatic int ram_clear_rows(int depth);
    return (depth < RAM_TILE_DEPTH) ? depth : RAM_TILE_DEPTH;
  endfunction

endpackage
