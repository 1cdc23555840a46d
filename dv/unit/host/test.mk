host_TOP = tb_nt_host_port
host_FILES = -f $(RTL_DIR)/pkg/pkg.f $(RTL_DIR)/if/nt_time_if.sv $(RTL_DIR)/if/nt_rx_if.sv \
  $(RTL_DIR)/if/nt_stream_if.sv $(RTL_DIR)/host/nt_host_port.sv \
  $(RTL_DIR)/check/nt_host_check.sv $(RTL_DIR)/check/nt_host_bind.sv \
  dv/unit/host/tb_nt_host_port.sv
host_FLAGS = $(UNIT_OPT_O0)
$(eval $(call unit_test,host))

