rtl/host/nt_host_port.sv
