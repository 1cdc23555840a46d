[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 60
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -D FORMAL --top nt_ingress_queue_formal -G NUM_PORTS=4 nt_pkg.sv nt_req_if.sv nt_fifo.sv nt_ingress_arb.sv nt_ingress_queue_formal.sv
prep -top nt_ingress_queue_formal

[files]
../../rtl/pkg/nt_pkg.sv
../../rtl/if/nt_req_if.sv
../../rtl/common/nt_fifo.sv
../../rtl/pipe/nt_ingress_arb.sv
nt_ingress_queue_formal.sv
