rtl/buf/nt_buf_arb.sv
rtl/buf/nt_buf_write.sv
rtl/buf/nt_buf_line.sv
rtl/buf/nt_buf_free.sv
rtl/buf/nt_buf_bank.sv
rtl/buf/nt_buf_balance.sv
rtl/buf/nt_buf_admit_bank.sv
rtl/buf/nt_buf_admit.sv
rtl/buf/nt_buffer.sv
