rtl/regs/nt_regs.sv
rtl/regs/nt_stats.sv
