[tasks]
narrow
medium
forward

[options]
mode prove
forward: depth 8

[engines]
narrow: abc pdr
medium: abc pdr
forward: smtbmc bitwuzla

[script]
narrow: exec -- sed -i -e "s/LEN_W = 12;/LEN_W = 4;/" nt_pkg.sv
narrow: exec -- sed -i -e "s/FRAC_W = 24;/FRAC_W = 2;/" -e "s/RATE_W = 28;/RATE_W = 3;/" -e "s/BURST_W = 20;/BURST_W = 3;/" -e "s/ELAPSED_W = 20;/ELAPSED_W = 4;/" nt_meter_pkg.sv
medium: exec -- sed -i -e "s/LEN_W = 12;/LEN_W = 6;/" nt_pkg.sv
medium: exec -- sed -i -e "s/FRAC_W = 24;/FRAC_W = 4;/" -e "s/RATE_W = 28;/RATE_W = 6;/" -e "s/BURST_W = 20;/BURST_W = 6;/" -e "s/ELAPSED_W = 20;/ELAPSED_W = 6;/" nt_meter_pkg.sv
forward: exec -- sed -i -e "s/LEN_W = 12;/LEN_W = 4;/" nt_pkg.sv
forward: exec -- sed -i -e "s/FRAC_W = 24;/FRAC_W = 30;/" -e "s/RATE_W = 28;/RATE_W = 31;/" -e "s/BURST_W = 20;/BURST_W = 3;/" -e "s/ELAPSED_W = 20;/ELAPSED_W = 4;/" -e "s/STAMP_W = 24;/STAMP_W = 6;/" nt_meter_pkg.sv
narrow: read_slang --top nt_meter_update_formal nt_pkg.sv nt_meter_pkg.sv nt_meter_terms.sv nt_meter_mark.sv nt_meter_update_formal.sv
medium: read_slang --top nt_meter_update_formal nt_pkg.sv nt_meter_pkg.sv nt_meter_terms.sv nt_meter_mark.sv nt_meter_update_formal.sv
narrow: prep -top nt_meter_update_formal
medium: prep -top nt_meter_update_formal
forward: read_slang --top nt_meter_forward_formal -G METER_COUNT=2 nt_pkg.sv nt_classify_pkg.sv nt_meter_pkg.sv nt_reg_bus_if.sv nt_reg_bus_ack.sv nt_ram_1r1w.sv nt_meter_terms.sv nt_meter_mark.sv nt_meter_regs.sv nt_meter.sv nt_meter_forward_formal.sv
forward: prep -top nt_meter_forward_formal

[files]
../../rtl/pkg/nt_pkg.sv
../../rtl/meter/nt_meter_pkg.sv
../../rtl/meter/nt_meter_terms.sv
../../rtl/meter/nt_meter_mark.sv
nt_meter_update_formal.sv
forward: ../../rtl/pipe/nt_classify_pkg.sv
forward: ../../rtl/if/nt_reg_bus_if.sv
forward: ../../rtl/common/nt_reg_bus_ack.sv
forward: ../../rtl/common/nt_ram_1r1w.sv
forward: ../../rtl/meter/nt_meter_regs.sv
forward: ../../rtl/meter/nt_meter.sv
forward: nt_meter_forward_formal.sv
