regs_TOP = tb_nt_regs
regs_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  -f $(RTL_DIR)/regs/regs.f $(RTL_DIR)/check/nt_regs_check.sv \
  $(RTL_DIR)/check/nt_regs_txts_check.sv $(RTL_DIR)/check/nt_regs_bind.sv \
  $(RTL_DIR)/check/nt_stats_check.sv $(RTL_DIR)/check/nt_stats_family_check.sv \
  $(RTL_DIR)/check/nt_stats_bind.sv dv/unit/regs/tb_nt_regs.sv
regs_FLAGS = --timing
$(eval $(call unit_test,regs))

# the four-port build, whose ports 4 to 7 read as zero
regs_p4_TOP = $(regs_TOP)
regs_p4_FILES = $(regs_FILES)
regs_p4_FLAGS = $(regs_FLAGS) -GNUM_PORTS=4 -GSTREAM_TABLE_SIZE=1024 -GMETER_COUNT=256 \
  -GFRER_HISTORY=2 -GGCL_DEPTH=16
$(eval $(call unit_test,regs_p4))

# register bus answers
regs_FILES += $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv
