ingress_TOP = tb_nt_ingress
ingress_FILES = -f $(RTL_DIR)/pkg/pkg.f $(RTL_DIR)/if/nt_rx_bus_if.sv \
  $(RTL_DIR)/if/nt_wr_done_if.sv $(RTL_DIR)/if/nt_req_if.sv $(RTL_DIR)/common/nt_fifo.sv \
  -f $(RTL_DIR)/chan/chan.f $(RTL_DIR)/check/nt_fifo_check.sv \
  $(RTL_DIR)/check/nt_common_bind.sv $(RTL_DIR)/check/nt_ingress_capture_check.sv \
  $(RTL_DIR)/check/nt_ingress_check.sv $(RTL_DIR)/check/nt_ingress_bind.sv \
  $(RTL_DIR)/check/nt_ingress_parser_check.sv $(RTL_DIR)/check/nt_ingress_capture_bind.sv \
  dv/unit/ingress/tb_nt_ingress.sv
ingress_FLAGS = $(UNIT_OPT_O0)
$(eval $(call unit_test,ingress))

# four-port build
ingress_min_TOP = $(ingress_TOP)
ingress_min_FILES = $(ingress_FILES)
ingress_min_FLAGS = -GNUM_PORTS=4 $(UNIT_OPT_O0)
$(eval $(call unit_test,ingress_min))
