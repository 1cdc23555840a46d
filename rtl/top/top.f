rtl/top/nt_bridge.sv
