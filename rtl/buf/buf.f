rtl/buf/nt_buffer.sv
