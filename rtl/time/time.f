rtl/time/nt_time_base.sv
