module nt_vlan
  import nt_pkg::*;
  import nt_classify_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // every unit reads its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // cycle 1
    input  logic                    in_valid,
    input  logic       [PORT_W-1:0] in_port,
    input  logic                    in_tagged,
    input  vid_t                    in_tag_vid,
    input  logic       [       2:0] in_tag_pcp,
    input  logic                    in_tag_dei,
    input  logic                    in_directed,
    output vid_t                    frame_vid,
    output logic       [       2:0] frame_pcp,
    output logic                    frame_dei,
    // a VLAN command reads only the index and the first data word
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_op_t               in_op,
    /* verilator lint_on UNUSEDSIGNAL */
    // cycle 3
    output logic                    frame_drop,
    // cycle 4
    output logic                    out_drop,
    output port_mask_t              out_member,
    output port_mask_t              out_untagged,
    output logic                    rsp_valid,
    output tbl_rsp_t                rsp,
    output logic                    clear_done
);

  typedef struct packed {
    port_mask_t untagged;
    port_mask_t member;
  } vlan_entry_t;

  localparam int VLAN_ENTRY_W = $bits(vlan_entry_t);
  localparam port_mask_t NETWORK_MASK = port_mask_t'((1 << NUM_PORTS) - 1);
  localparam port_mask_t VALID_MASK = NETWORK_MASK | port_mask_t'(1 << HOST_PORT);
  localparam vid_t DEFAULT_VID = vid_t'(1);

  /* verilator lint_off UNUSEDSIGNAL */

  port_cfg_t                port_cfg;

  /* verilator lint_on UNUSEDSIGNAL */
  logic                     has_vid;
  logic                     accept_drop;

  logic                     s2_valid;
  logic        [PORT_W-1:0] s2_port;
  logic                     s2_accept_drop;
  logic                     s2_directed;
  vid_t                     s2_vid;
  logic                     s2_cmd_read;
  logic                     s2_cmd_write;
  logic        [      15:0] s2_cmd_index;
  vlan_entry_t              s2_cmd_entry;

  logic        [PORT_W-1:0] s3_port;
  logic                     s3_accept_drop;
  logic                     s3_directed;
  logic                     s3_cmd_read;
  logic        [      15:0] s3_cmd_index;

  logic                     clearing;
  logic                     clear_rows;
  logic        [   VID_W:0] clear_index;
  logic                     ram_write;
  vid_t                     ram_write_addr;
  vlan_entry_t              ram_write_data;
  vlan_entry_t              ram_read_data;
  vlan_entry_t              entry;
  /* verilator lint_off UNUSEDSIGNAL */
  port_cfg_t                filter_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     is_member;

  // classification of the frame
  assign port_cfg  = port_config(cfg, in_port);
  assign has_vid   = in_tagged && in_tag_vid != '0;
  assign frame_vid = has_vid ? in_tag_vid : port_cfg.pvid;
  assign frame_pcp = in_tagged ? in_tag_pcp : port_cfg.default_pcp;
  assign frame_dei = in_tagged && in_tag_dei;

  always_comb begin
    case (port_cfg.accept_types)
      ACCEPT_TAGGED:   accept_drop = !has_vid;
      ACCEPT_UNTAGGED: accept_drop = has_vid;
      default:         accept_drop = 1'b0;
    endcase
  end

  // read and command stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_cmd_read <= 1'b0;
      s2_cmd_write <= 1'b0;
      s3_cmd_read <= 1'b0;
    end else begin
      s2_valid <= in_valid;
      s2_cmd_read <= in_op.kind == MAINT_VLAN_CMD && in_op.op == TBL_OP_READ;
      s2_cmd_write <= in_op.kind == MAINT_VLAN_CMD && in_op.op == TBL_OP_WRITE;
      s3_cmd_read <= s2_cmd_read;
    end
  end

  always_ff @(posedge clk) begin
    s2_port <= in_port;
    s2_accept_drop <= accept_drop;
    s2_directed <= in_directed;
    s2_vid <= (in_op.kind == MAINT_VLAN_CMD) ? in_op.index[VID_W-1:0] : frame_vid;
    s2_cmd_index <= in_op.index;
    s2_cmd_entry <= '{
        untagged: in_op.mac[16+:MAX_DEST] & VALID_MASK,
        member: in_op.mac[0+:MAX_DEST] & VALID_MASK
    };
    s3_port <= s2_port;
    s3_accept_drop <= s2_accept_drop;
    s3_directed <= s2_directed;
    s3_cmd_index <= s2_cmd_index;
  end

  // zero one row of every tile a cycle, then give VID 1 every network port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_rows <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == (VID_W + 1)'(RAM_TILE_DEPTH - 1)) begin
        clear_rows <= 1'b0;
      end
      if (!clear_rows) begin
        clearing <= 1'b0;
      end
    end
  end

  assign clear_done = !clearing;

  // a command write lands in the command's own cycle 2, so the next slot reads it
  always_comb begin
    if (clearing) begin
      ram_write = 1'b1;
      ram_write_addr = clear_rows ? clear_index[VID_W-1:0] : DEFAULT_VID;
      ram_write_data = clear_rows ? '0 : '{untagged: NETWORK_MASK, member: NETWORK_MASK};
    end else begin
      ram_write = s2_cmd_write;
      ram_write_addr = s2_vid;
      ram_write_data = s2_cmd_entry;
    end
  end

  nt_ram_1r1w #(
      .DEPTH(NUM_VLANS),
      .WIDTH(VLAN_ENTRY_W)
  ) u_table (
      .clk            (clk),
      .write_enable   (ram_write),
      .write_addr     (ram_write_addr),
      .write_data     (ram_write_data),
      .write_all_tiles(clear_rows),
      .read_enable    (s2_valid || s2_cmd_read),
      .read_addr      (s2_vid),
      .read_data      (ram_read_data)
  );

  // member check
  assign entry = ram_read_data;
  assign filter_cfg = port_config(cfg, s3_port);
  assign is_member = (entry.member & port_bit(s3_port)) != '0;
  assign frame_drop = !s3_directed && (s3_accept_drop || (filter_cfg.ingress_filter && !is_member));

  always_ff @(posedge clk) begin
    out_drop <= frame_drop;
    out_member <= entry.member;
    out_untagged <= entry.untagged;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= s3_cmd_read || s2_cmd_write;
    end
  end

  always_ff @(posedge clk) begin
    rsp.status <= TBL_OK;
    rsp.index  <= s3_cmd_read ? s3_cmd_index : s2_cmd_index;
    rsp.data   <= '0;
    if (s3_cmd_read) begin
      rsp.data[0] <= {7'b0, entry.untagged, 7'b0, entry.member};
    end
  end

endmodule
