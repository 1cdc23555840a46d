rtl/common/nt_fifo.sv
rtl/macro/fakeregfile_128x64.sv
rtl/common/nt_ram_1r1w.sv
rtl/common/nt_ram_1rw.sv
rtl/common/nt_reg_bus_ack.sv
rtl/common/nt_reg_bus_null.sv
