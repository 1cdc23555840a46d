meter_TOP = tb_nt_meter
meter_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  $(RTL_DIR)/pipe/nt_classify_pkg.sv -f $(RTL_DIR)/streamid/streamid.f -f $(RTL_DIR)/filter/filter.f -f $(RTL_DIR)/meter/meter.f -f $(RTL_DIR)/frer/frer.f \
  $(RTL_DIR)/check/nt_meter_check.sv $(RTL_DIR)/check/nt_meter_bind.sv \
  dv/unit/meter/meter_model_pkg.sv dv/unit/meter/tb_nt_meter.sv
meter_FLAGS = --timing
meter_TIMEOUT = 600
$(eval $(call unit_test,meter))

# the smallest and largest meter counts
meter_min_TOP = $(meter_TOP)
meter_min_FILES = $(meter_FILES)
meter_min_FLAGS = $(meter_FLAGS) -GMETER_COUNT=256 -GIDLE_CYCLES=2000 -GRATE_WINDOW=20000
meter_min_TIMEOUT = 600
$(eval $(call unit_test,meter_min))

meter_max_TOP = $(meter_TOP)
meter_max_FILES = $(meter_FILES)
meter_max_FLAGS = $(meter_FLAGS) -GMETER_COUNT=4096 -GIDLE_CYCLES=2000 -GRATE_WINDOW=20000
meter_max_TIMEOUT = 600
$(eval $(call unit_test,meter_max))

# register bus answers
meter_FILES += $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv
