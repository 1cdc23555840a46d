# registering a test (FLAGS, TIMEOUT in seconds, SEED, SIM, BUILD and ARGS are optional)
#   fifo_TOP = tb_nt_fifo
#   fifo_FILES = -f $(RTL_DIR)/common/common.f dv/unit/common/tb_nt_fifo.sv
#   fifo_FLAGS = -GDEPTH=5
#   fifo_TIMEOUT = 300
#   $(eval $(call unit_test,fifo))
# a test that runs another test's build with its own plusargs
#   fifo_full_BUILD = fifo
#   fifo_full_ARGS = +full
#   $(eval $(call unit_test,fifo_full))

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
# deferred count arbiter's node arrays make Verilator report a loop that the design does not have
COVERAGE ?= 0
COVERAGE_FLAGS_ON = --coverage-line --coverage-user -Wno-UNOPTFLAT
COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),$(COVERAGE_FLAGS_ON))
unit_coverage_args = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1)/coverage.dat)

# Under Verilator with coverage a build at -O0 takes less processor time to compile than at the default
# -Os or with -O1 on the evaluation code, and runs several times slower. The builds whose runs are short
# take it; the egress and scheduler builds keep -O1 on the evaluation code.
UNIT_OPT_O0 = -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# A test's build folder is that of the test it names in NAME_BUILD, or its own. Tests of one build
# that start together take a lock on the build, so one compiles and the others wait and find it up to
# date. The compile command is kept beside the executable, so a change of command also rebuilds it.
unit_build = $(or $($(1)_BUILD),$(1))
unit_exe = $(TEST_BUILD)/$(call unit_build,$(1))/obj/V$($(call unit_build,$(1))_TOP)
unit_compile = $(sim_compiler_$(or $($(1)_SIM),$(SIM))) $(UNIT_FLAGS) $(COVERAGE_FLAGS) $(LINT_CFG) \
  --top-module $($(1)_TOP) -Mdir $(TEST_BUILD)/$(1)/obj $($(1)_FLAGS) $($(1)_FILES)
unit_sources = $(wildcard $(RTL_DIR)/*.vlt $(RTL_DIR)/*/*.sv $(RTL_DIR)/*/*.f dv/unit/*/*.sv dv/unit/*/*.cpp) \
  dv/unit.mk $(wildcard dv/unit/*/test.mk)
unit_run = $(call unit_exe,$(1)) $(call unit_run_args,$(1)) $($(1)_ARGS) $(call unit_coverage_args,$($(1)_DIR))

.PHONY: unit-always
unit-always:

define unit_test
TESTS += $(1)
$(1)_DIR = $$(TEST_BUILD)/$(1)

ifeq ($$($(1)_BUILD),)
$$(TEST_BUILD)/$(1)/obj/V$$($(1)_TOP): $$(TEST_BUILD)/$(1)/obj/command $$(unit_sources)
	$$(call unit_compile,$(1))

$$(TEST_BUILD)/$(1)/obj/command: unit-always
	@mkdir -p $$(@D)
	@echo '$$(call unit_compile,$(1))' | cmp -s - $$@ || echo '$$(call unit_compile,$(1))' >$$@
endif

.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1):
	@mkdir -p $$(TEST_BUILD)/$$(call unit_build,$(1)) && flock $$(TEST_BUILD)/$$(call unit_build,$(1))/build.lock $$(MAKE) --no-print-directory $$(call unit_exe,$(1))

run-$(1):
	@mkdir -p $$($(1)_DIR)
	$$(call unit_run,$(1))

test-$(1): build-$(1)
	@mkdir -p $$($(1)_DIR)
	$$(call unit_run,$(1))
endef
