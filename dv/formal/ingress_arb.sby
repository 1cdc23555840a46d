[tasks]
ports8
ports4

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
ports8: read_slang --top nt_ingress_arb_formal -G NUM_PORTS=8 nt_pkg.sv nt_req_if.sv nt_ingress_arb.sv nt_ingress_arb_formal.sv
ports4: read_slang --top nt_ingress_arb_formal -G NUM_PORTS=4 nt_pkg.sv nt_req_if.sv nt_ingress_arb.sv nt_ingress_arb_formal.sv
prep -top nt_ingress_arb_formal
flatten
cutpoint nt_ingress_arb_formal/w:u_arb.cycle_count

[files]
../../rtl/pkg/nt_pkg.sv
../../rtl/if/nt_req_if.sv
../../rtl/pipe/nt_ingress_arb.sv
nt_ingress_arb_formal.sv
