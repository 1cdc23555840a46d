interface nt_egress_gate_if #(
    parameter int INDEX_W = 6
);
  import nt_pkg::*;
  import nt_sched_pkg::*;

  // register writes and commands
  gate_admin_t                         admin;
  cbs_cfg_t    [NUM_CLASSES-1:0]       cbs;
  logic                                config_change;
  logic                                gcl_write;
  logic        [    INDEX_W-1:0]       gcl_index;
  gate_entry_t                         gcl_entry;
  logic                                window_load;
  logic        [    INDEX_W-1:0]       window_index;

  // gate list and shaper state
  gate_entry_t                         admin_entry;
  logic        [NUM_CLASSES-1:0]       open;
  logic                                hold;
  logic                                swap;
  logic                                admin_pending;
  logic                                running;
  logic        [    INDEX_W-1:0]       oper_index;
  logic        [ INTERVAL_W-1:0]       oper_cycle_time;
  logic signed [NUM_CLASSES-1:0][31:0] credit;
  logic                                admin_clearing;

  modport regs(
      output admin, cbs, config_change, gcl_write, gcl_index, gcl_entry, window_load, window_index,
      input admin_entry, open, hold, swap, admin_pending, running, oper_index, oper_cycle_time,
      credit, admin_clearing
  );
  modport gates(
      input admin, cbs, config_change, gcl_write, gcl_index, gcl_entry, window_load, window_index,
      output admin_entry, open, hold, swap, admin_pending, running, oper_index, oper_cycle_time,
      credit, admin_clearing
  );
endinterface
