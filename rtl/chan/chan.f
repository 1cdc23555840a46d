rtl/chan/nt_ingress.sv
