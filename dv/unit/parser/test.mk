parser_TOP = tb_nt_parser
parser_FILES = -f $(RTL_DIR)/pkg/pkg.f $(RTL_DIR)/chan/nt_parser_capture.sv \
  $(RTL_DIR)/chan/nt_parser.sv $(RTL_DIR)/check/nt_ingress_capture_check.sv \
  $(RTL_DIR)/check/nt_ingress_parser_check.sv \
  $(RTL_DIR)/check/nt_ingress_capture_bind.sv dv/unit/parser/tb_nt_parser.sv
parser_FLAGS = $(UNIT_OPT_O0)
$(eval $(call unit_test,parser))

