rtl/mac/nt_mac_pkg.sv
rtl/mac/nt_crc32.sv
rtl/mac/nt_crc32_tail.sv
rtl/mac/nt_ts_offset.sv
rtl/mac/nt_elapsed_offset.sv
rtl/mac/nt_mac_rx.sv
rtl/mac/nt_mac_tx.sv
rtl/mac/nt_mm_regs.sv
rtl/mac/nt_mm_verify.sv
rtl/mac/nt_mm_rx.sv
rtl/mac/nt_mm_tx.sv
rtl/mac/nt_port.sv
