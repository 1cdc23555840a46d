# registering a test (FLAGS, TIMEOUT in seconds, SEED, SIM and plusargs in ARGS are optional)
#   fifo_TOP = tb_nt_fifo
#   fifo_FILES = -f $(RTL_DIR)/common/common.f dv/unit/common/tb_nt_fifo.sv
#   fifo_FLAGS = -GDEPTH=5
#   fifo_TIMEOUT = 300
#   $(eval $(call unit_test,fifo))

TEST_BUILD ?= build
TEST_SEED ?= 1
TEST_TIMEOUT ?= 600
BUILD_JOBS ?= 1
SIM ?= sim2

sim_compiler_verilator = verilator
sim_compiler_sim2 = $(SIM2_VERILATE)

# registers start random, so a missing reset shows
UNIT_FLAGS = --binary --assert --x-assign unique --x-initial unique --build-jobs $(BUILD_JOBS)
unit_run_args = +verilator+seed+$(or $($(1)_SEED),$(TEST_SEED)) +verilator+rand+reset+2

# line, branch and cover point coverage under Verilator, one data file a test; the counters on the
# egress arbiter tree's node arrays make Verilator report a loop that the design does not have
COVERAGE ?= 0
COVERAGE_FLAGS_ON = --coverage-line --coverage-user -Wno-UNOPTFLAT
COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),$(COVERAGE_FLAGS_ON))
unit_coverage_args = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1)/coverage.dat)

define unit_test
TESTS += $(1)
$(1)_DIR = $$(TEST_BUILD)/$(1)

.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1):
	@mkdir -p $$($(1)_DIR)
	$$(sim_compiler_$$(or $$($(1)_SIM),$$(SIM))) $$(UNIT_FLAGS) $$(COVERAGE_FLAGS) $$(LINT_CFG) --top-module $$($(1)_TOP) -Mdir $$($(1)_DIR)/obj $$($(1)_FLAGS) $$($(1)_FILES)

run-$(1):
	$$($(1)_DIR)/obj/V$$($(1)_TOP) $$(call unit_run_args,$(1)) $$($(1)_ARGS) $$(call unit_coverage_args,$$($(1)_DIR))

test-$(1): build-$(1)
	$$($(1)_DIR)/obj/V$$($(1)_TOP) $$(call unit_run_args,$(1)) $$($(1)_ARGS) $$(call unit_coverage_args,$$($(1)_DIR))
endef
