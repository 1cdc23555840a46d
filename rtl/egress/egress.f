rtl/egress/nt_egress.sv
