[tasks]
hist2
hist4

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
exec -- sed -i -e "s/FRER_COUNT = 512;/FRER_COUNT = 2;/" -e "s/FRER_W = 9;/FRER_W = 1;/" nt_pkg.sv
exec -- sed -i -e "s/HIST_LEN_W = 6;/HIST_LEN_W = 3;/" -e "s/TIME_W = 24;/TIME_W = 2;/" -e "s/PERIOD_W = 16;/PERIOD_W = 2;/" -e "s/BALANCE_W = 20;/BALANCE_W = 2;/" nt_frer_pkg.sv
hist2: exec -- sed -i -e "s/SEQ_NUM_W = 16;/SEQ_NUM_W = 3;/" nt_pkg.sv
hist4: exec -- sed -i -e "s/SEQ_NUM_W = 16;/SEQ_NUM_W = 4;/" nt_pkg.sv
hist2: read_slang --top nt_frer_recovery_formal -G FRER_HISTORY=2 nt_pkg.sv nt_frer_pkg.sv nt_ram_1r1w.sv nt_frer_recovery.sv nt_frer_recovery_formal.sv
hist4: read_slang --top nt_frer_recovery_formal -G FRER_HISTORY=4 nt_pkg.sv nt_frer_pkg.sv nt_ram_1r1w.sv nt_frer_recovery.sv nt_frer_recovery_formal.sv
prep -top nt_frer_recovery_formal

[files]
../../rtl/pkg/nt_pkg.sv
../../rtl/frer/nt_frer_pkg.sv
../../rtl/common/nt_ram_1r1w.sv
../../rtl/frer/nt_frer_recovery.sv
nt_frer_recovery_formal.sv
