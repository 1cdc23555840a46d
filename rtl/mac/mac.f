rtl/mac/nt_port.sv
