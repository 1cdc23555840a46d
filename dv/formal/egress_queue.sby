[tasks]
desc4
desc8

[options]
mode prove
depth 3

[engines]
desc4: smtbmc bitwuzla
desc8: smtbmc bitwuzla

[script]
exec -- sed -i -e "s/NUM_CLASSES = 8;/NUM_CLASSES = 2;/" -e "s/CLASS_W = 3;/CLASS_W = 1;/" nt_pkg.sv
desc4: exec -- sed -i -e "s/DESC_PER_PORT = 2048;/DESC_PER_PORT = 4;/" -e "s/DESC_W = 11;/DESC_W = 2;/" nt_pkg.sv
desc8: exec -- sed -i -e "s/DESC_PER_PORT = 2048;/DESC_PER_PORT = 8;/" -e "s/DESC_W = 11;/DESC_W = 3;/" nt_pkg.sv
read_slang --top nt_egress_queue_formal nt_pkg.sv nt_sched_pkg.sv nt_ram_1r1w.sv nt_egress_desc_free.sv nt_egress_queue.sv nt_egress_queue_formal.sv
prep -top nt_egress_queue_formal
flatten
cutpoint nt_egress_queue_formal/w:u_queue.alloc_ok nt_egress_queue_formal/w:u_queue.alloc_index nt_egress_queue_formal/w:u_queue.free_count

[files]
../../rtl/pkg/nt_pkg.sv
../../rtl/egress/nt_sched_pkg.sv
../../rtl/common/nt_ram_1r1w.sv
../../rtl/egress/nt_egress_desc_free.sv
../../rtl/egress/nt_egress_queue.sv
nt_egress_queue_formal.sv
