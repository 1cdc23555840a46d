module nt_gate_admin
  import nt_pkg::*;
  import nt_sched_pkg::*;
#(
    parameter  int GCL_DEPTH = 64,
    localparam int INDEX_W   = $clog2(GCL_DEPTH)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // register writes and the read window at GCL_INDEX
    input  logic                      write,
    input  logic        [INDEX_W-1:0] write_index,
    input  gate_entry_t               write_entry,
    input  logic                      window_load,
    input  logic        [INDEX_W-1:0] window_index,
    output gate_entry_t               window_entry,
    // install pass, which waits for a window load
    input  logic                      pass_read,
    input  logic        [INDEX_W-1:0] pass_index,
    output logic                      pass_grant,
    output gate_entry_t               pass_entry,
    output logic                      clearing
);

  localparam int ENTRY_BITS = $bits(gate_entry_t);
  localparam gate_entry_t CLEAR_ENTRY = '{states: '0, op: OP_SET_GATES, interval: MIN_INTERVAL};

  // clear after reset, one entry a cycle
  logic [INDEX_W-1:0] clear_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (32'(clear_index) == GCL_DEPTH - 1) begin
        clearing <= 1'b0;
      end
    end
  end

  // one read port for the window and the install pass, the window first
  gate_entry_t read_data;
  logic        window_fresh;

  assign pass_grant = pass_read && !window_load && !clearing;

  nt_ram_1r1w #(
      .DEPTH(GCL_DEPTH),
      .WIDTH(ENTRY_BITS)
  ) u_ram (
      .clk            (clk),
      .write_enable   (clearing || write),
      .write_addr     (clearing ? clear_index : write_index),
      .write_data     (clearing ? CLEAR_ENTRY : write_entry),
      .write_all_tiles(1'b0),
      .read_enable    (window_load || pass_grant),
      .read_addr      (window_load ? window_index : pass_index),
      .read_data      (read_data)
  );

  assign pass_entry = read_data;

  // The window shows the RAM's answer in the cycle after a load and keeps it after. Writes wait
  // for the end of initialization, so every entry reads as cleared until the clear is done.
  gate_entry_t window_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || clearing) begin
      window_fresh <= 1'b0;
      window_hold  <= CLEAR_ENTRY;
    end else begin
      window_fresh <= window_load;
      if (window_fresh) begin
        window_hold <= read_data;
      end
    end
  end

  assign window_entry = window_fresh ? read_data : window_hold;

endmodule
