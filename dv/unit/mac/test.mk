mac_port_TOP = tb_nt_port
mac_port_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f -f $(RTL_DIR)/mac/mac.f $(RTL_DIR)/check/nt_mac_rx_check.sv $(RTL_DIR)/check/nt_mac_tx_check.sv $(RTL_DIR)/check/nt_mac_port_check.sv $(RTL_DIR)/check/nt_mac_bind.sv dv/unit/mac/tb_nt_port.sv dv/unit/mac/tb_crc32.cpp
mac_port_FLAGS = -LDFLAGS -lz
mac_port_TIMEOUT = 600
$(eval $(call unit_test,mac_port))

# timestamp offset with sums on every seconds boundary
ts_offset_TOP = tb_nt_ts_offset
ts_offset_FILES = -f $(RTL_DIR)/pkg/pkg.f $(RTL_DIR)/mac/nt_ts_offset.sv $(RTL_DIR)/mac/nt_elapsed_offset.sv dv/unit/mac/tb_nt_ts_offset.sv
ts_offset_FLAGS = $(UNIT_OPT_O0)
$(eval $(call unit_test,ts_offset))

# MAC merge between two ports, with a line model and a model transmitter
mac_mm_TOP = tb_nt_mm
mac_mm_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f -f $(RTL_DIR)/mac/mac.f $(RTL_DIR)/check/nt_mac_rx_check.sv $(RTL_DIR)/check/nt_mac_tx_check.sv $(RTL_DIR)/check/nt_mac_port_check.sv $(RTL_DIR)/check/nt_mac_bind.sv $(RTL_DIR)/check/nt_mm_tx_check.sv $(RTL_DIR)/check/nt_mm_rx_check.sv $(RTL_DIR)/check/nt_mm_bind.sv dv/unit/mac/tb_nt_mm.sv dv/unit/mac/tb_crc32.cpp
mac_mm_FLAGS = -LDFLAGS -lz
mac_mm_TIMEOUT = 600
$(eval $(call unit_test,mac_mm))

# register bus answers
mac_mm_FILES += $(RTL_DIR)/check/nt_reg_bus_ack_check.sv $(RTL_DIR)/check/nt_reg_bus_bind.sv

# the port holds the transparent clock stages
mac_port_FILES += -f $(RTL_DIR)/tc/tc.f
mac_mm_FILES += -f $(RTL_DIR)/tc/tc.f
