module nt_stream_gate
  import nt_pkg::*;
  import nt_filter_gate_pkg::*;
#(
    parameter int GCL_DEPTH = 64,
    localparam int ENTRY_W = $clog2(GCL_DEPTH),
    localparam int LIST_ADDR_W = BANK_INDEX_W + 1 + ENTRY_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
           nt_time_if.sink                   time_in,
    // cycle 7: the frame's arrival names its last-byte time
    input  logic                             time_valid,
    input  logic           [  ARRIVAL_W-1:0] time_arrival,
    // cycle 8: gate lookup, answered in cycle 9
    input  logic                             lookup_valid,
    input  logic           [     GATE_W-1:0] lookup_gate,
    output gate_state_t                      gate_state,
    // command side
    input  logic                             mail_valid,
    input  gate_mail_t                       mail,
    output logic                             mail_taken,
    input  logic                             list_write,
    input  logic           [GATE_BANK_W-1:0] list_write_bank,
    input  logic           [LIST_ADDR_W-1:0] list_write_addr,
    input  gate_entry_t                      list_write_data,
    input  logic           [     GATE_W-1:0] swap_gate,
    output ptp_time_t                        swap_time,
    output gate_status_t   [ GATE_COUNT-1:0] status,
    output logic           [ GATE_COUNT-1:0] sel,
    input  logic                             invalid_write,
    input  logic           [     GATE_W-1:0] invalid_gate,
    input  logic                             invalid_enable,
    input  logic                             invalid_state,
    output logic           [ GATE_COUNT-1:0] close_on_invalid,
    output logic           [ GATE_COUNT-1:0] closed_invalid,
    output logic                             irq_swap,
    output logic                             clear_done
);

  localparam int RING_DEPTH = 64;
  localparam int RING_W = 6;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    ptp_time_t          now;
  } ring_entry_t;

  ptp_time_t                       now_view;
  logic                            jump_view;
  logic         [   ARRIVAL_W-1:0] cycle_count;
  logic         [      RING_W-1:0] ring_write_addr;
  logic         [     EPOCH_W-1:0] epoch;
  ptp_time_t                       now_ahead;
  ring_entry_t                     ring_write_data;
  logic         [      RING_W-1:0] ring_read_addr;
  ring_entry_t                     s8_time;
  ring_entry_t                     s9_time;

  logic                            visit_valid;
  logic         [BANK_INDEX_W-1:0] visit_index;
  logic         [  GATE_BANKS-1:0] bank_clear_done;
  logic         [  GATE_BANKS-1:0] bank_mail_taken;
  logic         [  GATE_BANKS-1:0] bank_irq_swap;
  gate_record_t [  GATE_BANKS-1:0] bank_record;
  ptp_time_t    [  GATE_BANKS-1:0] bank_swap;

  logic                            s9_valid;
  logic         [      GATE_W-1:0] s9_gate;
  logic         [ GATE_BANK_W-1:0] swap_bank;
  gate_record_t                    s9_record;
  logic         [  GATE_CHANGES:0] s9_count;
  gate_state_t                     s9_state;

  // The time is registered at the input and every user takes it a cycle late. The ring therefore
  // writes each cycle's time in the next cycle, at the counter less one, and stays exact.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_view <= 1'b0;
    end else begin
      jump_view <= time_in.jump;
    end
  end

  always_ff @(posedge clk) begin
    now_view <= time_in.now;
  end

  // the arbiter's cycle counter, zero in the first cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
      ring_write_addr <= '1;
      epoch <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
      ring_write_addr <= cycle_count[RING_W-1:0];
      epoch <= epoch + EPOCH_W'(jump_view);
    end
  end

  always_ff @(posedge clk) begin
    now_ahead <= time_add(now_view, AHEAD_NS);
  end

  // time of each of the last 64 cycles; the look-back is at most 45
  assign ring_write_data = '{epoch: epoch + EPOCH_W'(jump_view), now: now_view};
  assign ring_read_addr  = RING_W'(time_arrival - ARRIVAL_W'(RX_REQ_LATENCY));

  nt_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH($bits(ring_entry_t))
  ) u_time_ring (
      .clk            (clk),
      .write_enable   (1'b1),
      .write_addr     (ring_write_addr),
      .write_data     (ring_write_data),
      .write_all_tiles(1'b0),
      .read_enable    (time_valid),
      .read_addr      (ring_read_addr),
      .read_data      (s8_time)
  );

  // visits: every bank refreshes one gate a cycle, each gate every 32 cycles
  assign clear_done = &bank_clear_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visit_valid <= 1'b0;
      visit_index <= '0;
    end else begin
      visit_valid <= clear_done;
      if (visit_valid) begin
        visit_index <= visit_index + 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < GATE_BANKS; bank++) begin : g_bank
    logic [BANK_GATES-1:0] bank_run;
    logic [BANK_GATES-1:0] bank_pending;
    logic [BANK_GATES-1:0] bank_resync;
    logic [BANK_GATES-1:0] bank_sel;

    nt_gate_engine #(
        .BANK     (bank),
        .GCL_DEPTH(GCL_DEPTH)
    ) u_engine (
        .clk            (clk),
        .rst_n          (rst_n),
        .now            (now_view),
        .now_ahead      (now_ahead),
        .jump           (jump_view),
        .epoch          (epoch),
        .visit_valid    (visit_valid),
        .visit_index    (visit_index),
        .mail_valid     (mail_valid),
        .mail           (mail),
        .mail_taken     (bank_mail_taken[bank]),
        .list_write     (list_write && list_write_bank == GATE_BANK_W'(bank)),
        .list_write_addr(list_write_addr),
        .list_write_data(list_write_data),
        .record_read    (lookup_valid && lookup_gate[GATE_BANK_W-1:0] == GATE_BANK_W'(bank)),
        .record_index   (lookup_gate[GATE_W-1:GATE_BANK_W]),
        .record_data    (bank_record[bank]),
        .swap_index     (swap_gate[GATE_W-1:GATE_BANK_W]),
        .swap_data      (bank_swap[bank]),
        .status_run     (bank_run),
        .status_pending (bank_pending),
        .status_resync  (bank_resync),
        .sel            (bank_sel),
        .irq_swap       (bank_irq_swap[bank]),
        .clear_done     (bank_clear_done[bank])
    );

    // gate g is index g / 8 of bank g % 8
    for (genvar index = 0; index < BANK_GATES; index++) begin : g_gate
      assign status[index*GATE_BANKS+bank] = '{
              run: bank_run[index],
              config_pending: bank_pending[index],
              resync: bank_resync[index]
          };
      assign sel[index*GATE_BANKS+bank] = bank_sel[index];
    end
  end

  assign mail_taken = |bank_mail_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_swap <= 1'b0;
    end else begin
      irq_swap <= |bank_irq_swap;
    end
  end

  always_ff @(posedge clk) begin
    swap_bank <= swap_gate[GATE_BANK_W-1:0];
  end

  assign swap_time = bank_swap[swap_bank];

  // cycle 9: the state at the frame's last byte
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s9_valid <= 1'b0;
    end else begin
      s9_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    s9_gate <= lookup_gate;
    s9_time <= s8_time;
  end

  // The seconds and nanoseconds compares run side by side and the five results count up the
  // record's change times, which the engine keeps in ascending order.
  always_comb begin
    s9_record = bank_record[s9_gate[GATE_BANK_W-1:0]];
    s9_count  = '0;
    for (int change = 0; change < GATE_CHANGES; change++) begin
      s9_count[change+1] = time_at_or_after(s9_time.now, s9_record.changes[change]);
    end
    s9_state = s9_record.states[0];
    for (int change = 0; change < GATE_CHANGES; change++) begin
      if (s9_count[change+1]) begin
        s9_state = s9_record.states[change+1];
      end
    end
    if (s9_record.epoch != s9_time.epoch) begin
      s9_state = s9_record.admin;
    end
    gate_state = s9_state;
    if (closed_invalid[s9_gate]) begin
      gate_state.open = 1'b0;
    end
    if (!gate_state.open) begin
      gate_state.ipv_valid = 1'b0;
    end
  end

  // closed-due-to-invalid-receive state; a command wins over a frame in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_on_invalid <= '0;
      closed_invalid   <= '0;
    end else begin
      if (s9_valid && !gate_state.open && close_on_invalid[s9_gate]) begin
        closed_invalid[s9_gate] <= 1'b1;
      end
      if (invalid_write) begin
        close_on_invalid[invalid_gate] <= invalid_enable;
        closed_invalid[invalid_gate]   <= invalid_state;
      end
    end
  end

endmodule
