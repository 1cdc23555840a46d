FRER_CHECKS = $(addprefix $(RTL_DIR)/check/nt_frer_,check.sv cmd_check.sv bind.sv)

frer_TOP = tb_nt_frer
frer_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  $(RTL_DIR)/pipe/nt_classify_pkg.sv $(RTL_DIR)/pipe/nt_pipe_delay.sv \
  $(addprefix $(RTL_DIR)/frer/nt_frer,_pkg.sv _recovery.sv _seqgen.sv .sv) $(FRER_CHECKS) \
  dv/unit/frer/frer_ref_pkg.sv dv/unit/frer/tb_nt_frer.sv
frer_FLAGS = $(UNIT_OPT_O0)
frer_TIMEOUT = 600
$(eval $(call unit_test,frer))

# the shortest history the build allows
frer_min_TOP = $(frer_TOP)
frer_min_FILES = $(frer_FILES)
frer_min_FLAGS = -GFRER_HISTORY=2 $(UNIT_OPT_O0)
frer_min_TIMEOUT = 600
$(eval $(call unit_test,frer_min))

# register bus answers
frer_FILES += $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv
