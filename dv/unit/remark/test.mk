remark_TOP = tb_nt_remark
remark_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  $(RTL_DIR)/egress/nt_egress_remark_regs.sv $(RTL_DIR)/egress/nt_egress_edit.sv \
  dv/unit/remark/tb_nt_remark.sv
remark_FLAGS = --timing $(UNIT_OPT_O0)
$(eval $(call unit_test,remark))

remark_p4_TOP = $(remark_TOP)
remark_p4_FILES = $(remark_FILES)
remark_p4_FLAGS = $(remark_FLAGS) -GNUM_PORTS=4
$(eval $(call unit_test,remark_p4))

# register bus answers
remark_FILES += $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv
