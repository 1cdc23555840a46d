[tasks]
desc4
desc8

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
desc4: exec -- sed -i -e "s/DESC_PER_PORT = 2048;/DESC_PER_PORT = 4;/" -e "s/DESC_W = 11;/DESC_W = 2;/" nt_pkg.sv
desc8: exec -- sed -i -e "s/DESC_PER_PORT = 2048;/DESC_PER_PORT = 8;/" -e "s/DESC_W = 11;/DESC_W = 3;/" nt_pkg.sv
read_slang --top nt_egress_desc_free_formal nt_pkg.sv nt_ram_1r1w.sv nt_egress_desc_free.sv nt_egress_desc_free_formal.sv
prep -top nt_egress_desc_free_formal

[files]
../../rtl/pkg/nt_pkg.sv
../../rtl/common/nt_ram_1r1w.sv
../../rtl/egress/nt_egress_desc_free.sv
nt_egress_desc_free_formal.sv
