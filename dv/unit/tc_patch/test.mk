# transparent clock stage alone under a model MAC, and ahead of a transmit MAC to the line
tc_patch_TOP = tb_nt_tc_patch
tc_patch_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f -f $(RTL_DIR)/mac/mac.f -f $(RTL_DIR)/tc/tc.f $(RTL_DIR)/check/nt_tc_patch_check.sv $(RTL_DIR)/check/nt_tc_bind.sv dv/unit/tc_patch/tb_nt_tc_patch.sv dv/unit/mac/tb_crc32.cpp
tc_patch_FLAGS = --timing -LDFLAGS -lz $(UNIT_OPT_O0)
tc_patch_TIMEOUT = 600
$(eval $(call unit_test,tc_patch))
