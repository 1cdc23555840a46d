rtl/check/nt_common_bind.sv
rtl/check/nt_fifo_check.sv
