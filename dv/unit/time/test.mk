time_base_TOP = tb_nt_time_base
time_base_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/time/time.f \
  $(RTL_DIR)/check/nt_time_check.sv $(RTL_DIR)/check/nt_time_bind.sv dv/unit/time/tb_nt_time_base.sv
$(eval $(call unit_test,time_base))

