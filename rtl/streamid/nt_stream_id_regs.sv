module nt_stream_id_regs
  import nt_pkg::*;
  import nt_stream_id_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           nt_reg_bus_if.device                bus,
    output id_port_cfg_t        [MAX_DEST-1:0] port_cfg,
    output logic                [        31:0] key_ctrl_reg,
    output logic                [        31:0] key_ports_reg,
    output logic                [STREAM_W-1:0] key_handle_reg,
    // a read or lookup loads the key registers as it answers
    input  logic                               load_valid,
    input  logic                [        31:0] load_ctrl,
    input  logic                [        31:0] load_ports,
    input  logic                [STREAM_W-1:0] load_handle,
    input  logic                               load_entry_valid,
    input  logic                [ COUNT_W-1:0] entry_count,
    input  logic                [   STASH_W:0] stash_count
);

  localparam logic [11:0] ADDR_KEY_CTRL = 12'h040;
  localparam logic [11:0] ADDR_KEY_PORTS = 12'h044;
  localparam logic [11:0] ADDR_KEY_HANDLE = 12'h048;
  localparam logic [11:0] ADDR_TABLE_STATUS = 12'h04C;
  localparam logic [31:0] KEY_CTRL_MASK = 32'h00FF_3F07;

  logic [ 9:0] wr_word;
  logic [ 9:0] rd_word;
  logic [31:0] wr_mask;
  logic        wr_port;
  logic        rd_port;
  logic        key_valid_reg;
  logic [31:0] port_word     [MAX_DEST];
  logic [31:0] rd_value;
  logic        rd_mapped;
  logic        wr_mapped;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  assign wr_word = bus.wr_addr[11:2];
  assign rd_word = bus.rd_addr[11:2];
  assign wr_port = wr_word < 10'(MAX_DEST);
  assign rd_port = rd_word < 10'(MAX_DEST);

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      wr_mask[8*byte_index+:8] = {8{bus.wr_strb[byte_index]}};
    end
  end

  always_comb begin
    for (int port = 0; port < MAX_DEST; port++) begin
      port_word[port] = '0;
      port_word[port][1:0] = port_cfg[port].mac_kind;
      port_word[port][4] = port_cfg[port].ip_enable;
      port_word[port][5] = port_cfg[port].ip_ports;
    end
  end

  assign wr_mapped = wr_port || {bus.wr_addr[11:2], 2'b0} inside
      {ADDR_KEY_CTRL, ADDR_KEY_PORTS, ADDR_KEY_HANDLE, ADDR_TABLE_STATUS};

  always_comb begin
    rd_mapped = 1'b1;
    rd_value  = '0;
    if (rd_port) begin
      rd_value = port_word[rd_word[3:0]];
    end else begin
      case ({
        rd_word, 2'b0
      })
        ADDR_KEY_CTRL: rd_value = key_ctrl_reg;
        ADDR_KEY_PORTS: rd_value = key_ports_reg;
        ADDR_KEY_HANDLE: rd_value = {key_valid_reg, 18'h0, key_handle_reg};
        ADDR_TABLE_STATUS: rd_value = {11'h0, stash_count, 2'b0, entry_count};
        default: rd_mapped = 1'b0;
      endcase
    end
  end

  // writes; a command's load wins over a software write in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_cfg <= '0;
      key_ctrl_reg <= '0;
      key_ports_reg <= '0;
      key_handle_reg <= '0;
      key_valid_reg <= 1'b0;
    end else begin
      if (bus.wr_valid && wr_port && bus.wr_strb[0]) begin
        port_cfg[wr_word[3:0]].mac_kind  <= key_kind_e'(bus.wr_data[1:0]);
        port_cfg[wr_word[3:0]].ip_enable <= bus.wr_data[4];
        port_cfg[wr_word[3:0]].ip_ports  <= bus.wr_data[5];
      end
      if (bus.wr_valid && {wr_word, 2'b0} == ADDR_KEY_CTRL) begin
        key_ctrl_reg <= merge(key_ctrl_reg, bus.wr_data, wr_mask & KEY_CTRL_MASK);
      end
      if (bus.wr_valid && {wr_word, 2'b0} == ADDR_KEY_PORTS) begin
        key_ports_reg <= merge(key_ports_reg, bus.wr_data, wr_mask);
      end
      if (bus.wr_valid && {wr_word, 2'b0} == ADDR_KEY_HANDLE) begin
        key_handle_reg <= STREAM_W'(merge(32'(key_handle_reg), bus.wr_data, wr_mask));
      end
      if (load_valid) begin
        key_ctrl_reg   <= load_ctrl & KEY_CTRL_MASK;
        key_ports_reg  <= load_ports;
        key_handle_reg <= load_handle;
        key_valid_reg  <= load_entry_valid;
      end
    end
  end

  nt_reg_bus_ack u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .wr_mapped(wr_mapped),
      .wr_hold  (1'b0),
      .wr_done  (1'b0),
      .rd_mapped(rd_mapped),
      .rd_value (rd_value)
  );

endmodule
