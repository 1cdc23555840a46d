fifo_TOP = tb_nt_fifo
fifo_FILES = -f $(RTL_DIR)/common/common.f $(RTL_DIR)/check/nt_fifo_check.sv $(RTL_DIR)/check/nt_common_bind.sv dv/unit/common/tb_nt_fifo.sv
$(eval $(call unit_test,fifo))

# the same bench under the second simulator
fifo_sim2_TOP = $(fifo_TOP)
fifo_sim2_FILES = $(fifo_FILES)
fifo_sim2_SIM = sim2
$(eval $(call unit_test,fifo_sim2))
