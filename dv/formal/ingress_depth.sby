[tasks]
ports8
ports4

[options]
mode prove

[engines]
abc pdr

[script]
ports8: read_slang --top nt_ingress_depth_formal -G REQ_QUEUE_DEPTH=3 -G PICK_BOUND=26 nt_fifo.sv nt_ingress_depth_formal.sv
ports4: read_slang --top nt_ingress_depth_formal -G REQ_QUEUE_DEPTH=2 -G PICK_BOUND=16 nt_fifo.sv nt_ingress_depth_formal.sv
prep -top nt_ingress_depth_formal

[files]
../../rtl/common/nt_fifo.sv
nt_ingress_depth_formal.sv
