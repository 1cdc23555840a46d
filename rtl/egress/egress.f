rtl/egress/nt_sched_pkg.sv
rtl/egress/nt_egress_channel_if.sv
rtl/egress/nt_egress_gate_if.sv
rtl/egress/nt_egress_desc_free.sv
rtl/egress/nt_egress_queue.sv
rtl/egress/nt_gate_start.sv
rtl/egress/nt_gate_admin.sv
rtl/egress/nt_gate_list.sv
rtl/egress/nt_sched_cbs.sv
rtl/egress/nt_sched_track.sv
rtl/egress/nt_sched_regs.sv
rtl/egress/nt_sched.sv
rtl/egress/nt_egress_bank_arb.sv
rtl/egress/nt_egress_read_count.sv
rtl/egress/nt_egress_defer.sv
rtl/egress/nt_egress_defer_arb.sv
rtl/egress/nt_egress_reader.sv
rtl/egress/nt_egress_remark_regs.sv
rtl/egress/nt_egress_edit.sv
rtl/egress/nt_egress_rtag.sv
rtl/egress/nt_egress_dest.sv
rtl/egress/nt_egress_channel.sv
rtl/egress/nt_egress.sv
