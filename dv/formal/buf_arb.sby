[tasks]
ports8
ports4

[options]
mode prove

[engines]
abc pdr

[script]
ports8: read_slang --top nt_buf_arb_formal -G N=17 nt_buf_arb.sv nt_buf_arb_formal.sv
ports4: read_slang --top nt_buf_arb_formal -G N=9 nt_buf_arb.sv nt_buf_arb_formal.sv
prep -top nt_buf_arb_formal

[files]
../../rtl/buf/nt_buf_arb.sv
nt_buf_arb_formal.sv
