stream_gate_TOP = tb_nt_stream_gate
stream_gate_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  $(RTL_DIR)/pipe/nt_classify_pkg.sv $(RTL_DIR)/filter/nt_filter_gate_pkg.sv \
  $(RTL_DIR)/filter/nt_gate_search.sv $(RTL_DIR)/filter/nt_gate_engine.sv \
  $(RTL_DIR)/filter/nt_gate_cmd.sv $(RTL_DIR)/filter/nt_stream_gate.sv \
  $(RTL_DIR)/filter/nt_stream_filter.sv $(RTL_DIR)/filter/nt_filter_gate.sv \
  $(addprefix $(RTL_DIR)/check/nt_stream_,gate_check.sv filter_check.sv) \
  $(RTL_DIR)/check/nt_filter_gate_bind.sv \
  dv/unit/stream_gate/stream_gate_ref_pkg.sv dv/unit/stream_gate/tb_nt_stream_gate.sv
stream_gate_FLAGS = $(UNIT_OPT_O0)
stream_gate_TIMEOUT = 600
$(eval $(call unit_test,stream_gate))

stream_gate_min_TOP = $(stream_gate_TOP)
stream_gate_min_FILES = $(stream_gate_FILES)
stream_gate_min_FLAGS = -GGCL_DEPTH=16 -GMETER_COUNT=256
stream_gate_min_TIMEOUT = 600
$(eval $(call unit_test,stream_gate_min))

# register bus answers
stream_gate_FILES += $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv
