fifo_TOP = tb_nt_fifo
fifo_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/common/common.f $(RTL_DIR)/check/nt_fifo_check.sv $(RTL_DIR)/check/nt_common_bind.sv dv/unit/common/tb_nt_fifo.sv
fifo_FLAGS = $(UNIT_OPT_O0)
$(eval $(call unit_test,fifo))

# RAM wrapper: a flop array of two tile rows and a tiled array of three rows and two columns
ram_1r1w_TOP = tb_nt_ram_1r1w
ram_1r1w_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/common/common.f dv/unit/common/tb_nt_ram_1r1w.sv
ram_1r1w_FLAGS = --timing -GDEPTH=256 -GWIDTH=8 $(UNIT_OPT_O0)
$(eval $(call unit_test,ram_1r1w))

ram_1r1w_tiles_TOP = $(ram_1r1w_TOP)
ram_1r1w_tiles_FILES = $(ram_1r1w_FILES)
ram_1r1w_tiles_FLAGS = --timing -GDEPTH=384 -GWIDTH=70 $(UNIT_OPT_O0)
$(eval $(call unit_test,ram_1r1w_tiles))

# one-port RAM wrapper: 100 entries of 37 bits, and two entries of one bit (a one-bit address)
ram_1rw_TOP = tb_nt_ram_1rw
ram_1rw_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/common/common.f dv/unit/common/tb_nt_ram_1rw.sv
ram_1rw_FLAGS = --timing -GDEPTH=100 -GWIDTH=37 $(UNIT_OPT_O0)
$(eval $(call unit_test,ram_1rw))

ram_1rw_two_TOP = $(ram_1rw_TOP)
ram_1rw_two_FILES = $(ram_1rw_FILES)
ram_1rw_two_FLAGS = --timing -GDEPTH=2 -GWIDTH=1 $(UNIT_OPT_O0)
$(eval $(call unit_test,ram_1rw_two))
