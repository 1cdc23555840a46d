[tasks]
cells4

[options]
mode prove

[engines]
abc pdr

[script]
cells4: read_slang --top nt_egress_read_count_formal -G CELLS_PER_BANK=4 nt_pkg.sv nt_ram_1r1w.sv nt_egress_read_count.sv nt_egress_read_count_formal.sv
prep -top nt_egress_read_count_formal

[files]
../../rtl/pkg/nt_pkg.sv
../../rtl/common/nt_ram_1r1w.sv
../../rtl/egress/nt_egress_read_count.sv
nt_egress_read_count_formal.sv
