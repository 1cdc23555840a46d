parser_TOP = tb_nt_parser
parser_FILES = -f $(RTL_DIR)/pkg/pkg.f $(RTL_DIR)/chan/nt_parser_capture.sv \
  $(RTL_DIR)/chan/nt_parser.sv $(RTL_DIR)/check/nt_ingress_capture_check.sv \
  $(RTL_DIR)/check/nt_ingress_parser_check.sv \
  $(RTL_DIR)/check/nt_ingress_capture_bind.sv dv/unit/parser/tb_nt_parser.sv
$(eval $(call unit_test,parser))

# the same bench under the second simulator
parser_sim2_TOP = $(parser_TOP)
parser_sim2_FILES = $(parser_FILES)
parser_sim2_SIM = sim2
$(eval $(call unit_test,parser_sim2))
