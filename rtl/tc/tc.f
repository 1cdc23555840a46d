rtl/tc/nt_tc_patch.sv
