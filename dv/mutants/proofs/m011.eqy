[gold]
read_slang gold/pkg/nt_pkg.sv gold/chan/nt_parser_capture.sv gold/chan/nt_parser.sv --top nt_parser
prep -top nt_parser

[gate]
read_slang gate/pkg/nt_pkg.sv gate/chan/nt_parser_capture.sv gate/chan/nt_parser.sv --top nt_parser
prep -top nt_parser

[strategy simple]
use sat
depth 2
