sched_TOP = tb_nt_sched
sched_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  -f $(RTL_DIR)/egress/egress.f $(EGRESS_CHECKS) dv/unit/sched/tb_nt_sched.sv
sched_FLAGS = -MAKEFLAGS OPT_FAST=-O1
$(eval $(call unit_test,sched))

# smallest and largest gate lists
sched_gcl16_TOP = $(sched_TOP)
sched_gcl16_FILES = $(sched_FILES)
sched_gcl16_FLAGS = -GGCL_DEPTH=16 -MAKEFLAGS OPT_FAST=-O1
$(eval $(call unit_test,sched_gcl16))

sched_gcl256_TOP = $(sched_TOP)
sched_gcl256_FILES = $(sched_FILES)
sched_gcl256_FLAGS = -GGCL_DEPTH=256 -MAKEFLAGS OPT_FAST=-O1
$(eval $(call unit_test,sched_gcl256))

# a frame that cannot start goes back to its queue and does not hold its MAC
sched_return_BUILD = sched
sched_return_ARGS = +return_only
$(eval $(call unit_test,sched_return))

# register bus answers
sched_FILES += $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv
