BUFFER_TB_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  -f $(RTL_DIR)/buf/buf.f $(RTL_DIR)/check/nt_fifo_check.sv $(RTL_DIR)/check/nt_common_bind.sv \
  $(RTL_DIR)/check/nt_buf_check.sv $(RTL_DIR)/check/nt_buf_bank_check.sv \
  $(RTL_DIR)/check/nt_buf_write_check.sv $(RTL_DIR)/check/nt_buf_line_check.sv \
  $(RTL_DIR)/check/nt_buf_free_check.sv $(RTL_DIR)/check/nt_buf_admit_check.sv \
  $(RTL_DIR)/check/nt_buf_headroom_check.sv \
  $(RTL_DIR)/check/nt_buf_bind.sv dv/unit/buffer/tb_nt_buffer.sv

# random traffic with a reset, worst write alignment, bank imbalance, floods
buffer_TOP = tb_nt_buffer
buffer_FILES = $(BUFFER_TB_FILES)
buffer_FLAGS = $(UNIT_OPT_O0)
buffer_TIMEOUT = 900
$(eval $(call unit_test,buffer))

buffer4_TOP = tb_nt_buffer
buffer4_FILES = $(BUFFER_TB_FILES)
buffer4_FLAGS = -GNUM_PORTS=4 $(UNIT_OPT_O0)
buffer4_TIMEOUT = 900
$(eval $(call unit_test,buffer4))

# the pool of 4,096 cells that the layout takes, every scenario but the stripes
buffer4_pool_TOP = tb_nt_buffer
buffer4_pool_FILES = $(BUFFER_TB_FILES)
buffer4_pool_FLAGS = -GNUM_PORTS=4 -GPOOL_CELLS=4096 $(UNIT_OPT_O0)
buffer4_pool_TIMEOUT = 900
$(eval $(call unit_test,buffer4_pool))

# short frames kept by first bank, then long frames: allocation against the headroom
buffer_stripe_BUILD = buffer
buffer_stripe_ARGS = +stripe
buffer_stripe_TIMEOUT = 900
$(eval $(call unit_test,buffer_stripe))
