rtl/time/nt_time_copy.sv
rtl/time/nt_time_base.sv
