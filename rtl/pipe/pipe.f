rtl/pipe/nt_classify_pkg.sv
rtl/pipe/nt_pipe_delay.sv
rtl/pipe/nt_ingress_arb.sv
rtl/pipe/nt_maint_sched.sv
rtl/pipe/nt_vlan.sv
rtl/pipe/nt_fdb.sv
rtl/pipe/nt_fwd_decide.sv
rtl/pipe/nt_classify.sv
