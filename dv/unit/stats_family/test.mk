stats_family_TOP = tb_nt_stats_family
stats_family_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  -f $(RTL_DIR)/regs/regs.f $(RTL_DIR)/check/nt_stats_check.sv \
  $(RTL_DIR)/check/nt_stats_family_check.sv $(RTL_DIR)/check/nt_stats_bind.sv \
  $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv \
  dv/unit/stats_family/tb_nt_stats_family.sv dv/unit/stats_family/tb_nt_stats_family.cpp
stats_family_FLAGS = --timing $(UNIT_OPT_O0)
stats_family_TIMEOUT = 900
$(eval $(call unit_test,stats_family))

# the four-port build with the fewest meters, without the carry phase that takes most of the run
stats_family_p4_TOP = $(stats_family_TOP)
stats_family_p4_FILES = $(stats_family_FILES)
stats_family_p4_FLAGS = $(stats_family_FLAGS) -GNUM_PORTS=4 -GMETER_COUNT=256 -GCARRY_PHASE=0
stats_family_p4_TIMEOUT = 600
$(eval $(call unit_test,stats_family_p4))
