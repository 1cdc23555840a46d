module tb_nt_fifo;

  localparam int WIDTH = 16;
  localparam int DEPTH = 5;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int NUM_CYCLES = 20000;
  localparam int PHASE_CYCLES = 700;
  localparam int RESET_CYCLE = NUM_CYCLES / 2;
  localparam int WATCHDOG_CYCLES = NUM_CYCLES + 1000;

  logic               clk;
  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               pop;
  logic [  WIDTH-1:0] pop_data;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] model        [$];

  int                 cycle;
  int                 num_pushes;
  int                 num_pops;
  int                 full_cycles;
  int                 empty_cycles;

  nt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  nt_common_bind binds ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic check_state();
    if (count != COUNT_W'(model.size())) begin
      $fatal(1, "cycle %0d: count %0d, expected %0d", cycle, count, model.size());
    end
    if (empty != (model.size() == 0)) begin
      $fatal(1, "cycle %0d: empty %0b with %0d entries", cycle, empty, model.size());
    end
    if (full != (model.size() == DEPTH)) begin
      $fatal(1, "cycle %0d: full %0b with %0d entries", cycle, full, model.size());
    end
    if (model.size() != 0 && pop_data != model[0]) begin
      $fatal(1, "cycle %0d: pop_data %h, expected %h", cycle, pop_data, model[0]);
    end
  endtask

  // push-heavy, balanced and pop-heavy phases in turn
  function automatic int push_percent(int at_cycle);
    case ((at_cycle / PHASE_CYCLES) % 3)
      0: return 80;
      1: return 50;
      default: return 20;
    endcase
  endfunction

  initial begin
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(negedge clk);
      check_state();
      full_cycles += int'(full);
      empty_cycles += int'(empty);

      // reset with entries held
      if (cycle == RESET_CYCLE) begin
        push  = 1'b0;
        pop   = 1'b0;
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        model.delete();
        continue;
      end

      push = !full && ($urandom_range(99) < push_percent(cycle));
      pop = !empty && ($urandom_range(99) >= push_percent(cycle));
      push_data = WIDTH'($urandom);
      if (pop) begin
        void'(model.pop_front());
        num_pops++;
      end
      if (push) begin
        model.push_back(push_data);
        num_pushes++;
      end
    end

    if (full_cycles == 0 || empty_cycles == 0) begin
      $fatal(1, "fifo never full (%0d) or never empty (%0d)", full_cycles, empty_cycles);
    end
    $display("tb_nt_fifo: %0d pushes, %0d pops, full %0d cycles, empty %0d cycles", num_pushes,
             num_pops, full_cycles, empty_cycles);
    $finish;
  end

endmodule
