rtl/chan/nt_parser_capture.sv
rtl/chan/nt_parser.sv
rtl/chan/nt_ingress.sv
