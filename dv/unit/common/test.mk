fifo_TOP = tb_nt_fifo
fifo_FILES = -f $(RTL_DIR)/common/common.f $(RTL_DIR)/check/nt_fifo_check.sv $(RTL_DIR)/check/nt_common_bind.sv dv/unit/common/tb_nt_fifo.sv
fifo_FLAGS = $(UNIT_OPT_O0)
$(eval $(call unit_test,fifo))

