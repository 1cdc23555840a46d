# the full-load, pop and strip scenarios run for several minutes on a loaded machine
EGRESS_CHECKS = $(addprefix $(RTL_DIR)/check/nt_egress_,check.sv queue_check.sv read_check.sv \
  count_check.sv reader_check.sv return_check.sv defer_check.sv defer_arb_check.sv bind.sv) $(addprefix $(RTL_DIR)/check/nt_,sched_check.sv \
  gate_check.sv sched_pick_check.sv sched_wait_check.sv sched_bind.sv)

egress_TOP = tb_nt_egress
egress_FILES = -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f -f $(RTL_DIR)/common/common.f \
  -f $(RTL_DIR)/egress/egress.f $(EGRESS_CHECKS) dv/unit/egress/tb_nt_egress.sv
egress_FLAGS = -GNUM_PORTS=8 -MAKEFLAGS OPT_FAST=-O1
egress_TIMEOUT = 1800
$(eval $(call unit_test,egress))

# four-port build: two banks of 32,768 cells
egress_4p_TOP = $(egress_TOP)
egress_4p_FILES = $(egress_FILES)
egress_4p_FLAGS = -GNUM_PORTS=4 -MAKEFLAGS OPT_FAST=-O1
egress_4p_TIMEOUT = 1800
$(eval $(call unit_test,egress_4p))

# the sizes of the layout: 16 gate list entries, a pool of 4,096 cells and 512 descriptors a port,
# with the scenarios that meet those sizes
egress_4p_reduced_TOP = $(egress_TOP)
egress_4p_reduced_FILES = $(egress_FILES)
egress_4p_reduced_FLAGS = -GNUM_PORTS=4 -GGCL_DEPTH=16 -GPOOL_CELLS=4096 -GDESC_COUNT=512 \
  -MAKEFLAGS OPT_FAST=-O1
egress_4p_reduced_ARGS = +scenario=fill,random,reset
egress_4p_reduced_TIMEOUT = 1800
$(eval $(call unit_test,egress_4p_reduced))

# a seed whose line-rate scenario meets the transmit gap after a short last cell
egress_seed21_BUILD = egress
egress_seed21_SEED = 21
egress_seed21_TIMEOUT = 1800
$(eval $(call unit_test,egress_seed21))

# every frame stripped at line rate on every port, without the stripped frame's extra cycle
egress_strip_BUILD = egress
egress_strip_ARGS = +scenario=strip
egress_strip_TIMEOUT = 1800
$(eval $(call unit_test,egress_strip))

egress_strip_4p_BUILD = egress_4p
egress_strip_4p_ARGS = +scenario=strip
egress_strip_4p_TIMEOUT = 1800
$(eval $(call unit_test,egress_strip_4p))

# the third-cell scenario, with random R-TAG edits and then every R-TAG kept, which meets a late
# sop behind a three-cell frame in the four-port build and behind aligned first cells in the
# eight-port build
egress_third_4p_BUILD = egress_4p
egress_third_4p_ARGS = +scenario=third
egress_third_4p_TIMEOUT = 1800
$(eval $(call unit_test,egress_third_4p))

egress_third_BUILD = egress
egress_third_ARGS = +scenario=third
egress_third_TIMEOUT = 1800
$(eval $(call unit_test,egress_third))
