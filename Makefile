# every check runs even after one has failed
MAKEFLAGS += --keep-going

RTL_DIR ?= rtl
TOP = nt_bridge

include tools/tools.mk
include dv/unit.mk

# parameter sets checked by lint and elab
BUILDS = default min max
PARAMS_default = NUM_PORTS=8 STREAM_TABLE_SIZE=4096 METER_COUNT=1024 FRER_HISTORY=32 GCL_DEPTH=64
PARAMS_min = NUM_PORTS=4 STREAM_TABLE_SIZE=1024 METER_COUNT=256 FRER_HISTORY=2 GCL_DEPTH=16
PARAMS_max = NUM_PORTS=8 STREAM_TABLE_SIZE=8192 METER_COUNT=4096 FRER_HISTORY=32 GCL_DEPTH=256

DESIGN_F = $(RTL_DIR)/nt_bridge.f
CHECK_F = $(RTL_DIR)/check/check.f
LINT_CFG = $(RTL_DIR)/lint.vlt

# slang elaborates a bind only inside an instantiated module, so bind modules are extra tops
BIND_TOPS = $(basename $(notdir $(shell grep -h '_bind\.sv' $(CHECK_F))))

CHECK = dv/scripts/check

TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk)) $(wildcard dv/top/test.mk)

.PHONY: help lint elab test regress coverage mutants mutant-proofs model synth clean

help:
	@echo "make lint      Verilator and slang on the default, min and max builds"
	@echo "make elab      synthesis lint of the same builds"
	@echo "make test      every registered test once, each under its CI simulator (TESTS=name.. for a subset)"
	@echo "make test-NAME one test, built in build/NAME/"
	@echo "make coverage  line, branch and cover point coverage of the tests that run under Verilator"
	@echo "make regress   every test under the other simulator (not part of CI)"
	@echo "make formal    proofs of the buffer, ingress, egress queue, read count, recovery and meter properties"
	@echo "make mutants   mutation runs of the enabled units"
	@echo "make mutant-proofs  equivalence proofs of surviving mutants (not part of CI)"
	@echo "make model     Murphi models (not part of CI)"
	@echo "make synth     synthesis of the default build at the slow corner (not part of CI)"
	@echo "make pnr       layout of every unit at reduced sizes, one unit at a time (not part of CI)"
	@echo "make pnr-eq    equivalence of every routed unit with its RTL, after make pnr"
	@echo "make netlist-test    the synthesized transparent clock stage in its unit test"
	@echo "make netlist-xstart  the synthesized four-port build from unknown values through reset"

# the lint and elaboration jobs run in parallel
LINT_JOBS = $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
ELAB_JOBS = $(foreach b,$(BUILDS),elab-$(b))
CHECK_PARALLEL ?= $(shell nproc)

lint:
	@$(MAKE) --no-print-directory -j$(CHECK_PARALLEL) $(LINT_JOBS)

lint-verilator-%:
	@$(CHECK) $@ verilator --lint-only -Wall $(LINT_CFG) --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) -f $(DESIGN_F) -f $(CHECK_F)

lint-slang-%:
	@$(CHECK) $@ slang -Wextra -Werror $(addprefix --top ,$(TOP) $(BIND_TOPS)) \
	  $(addprefix -G ,$(PARAMS_$*)) -f $(DESIGN_F) -f $(CHECK_F)

elab:
	@$(MAKE) --no-print-directory -j$(CHECK_PARALLEL) $(ELAB_JOBS)

elab-%:
	@$(CHECK) $@ $(call synth_lint,$(TOP),$(PARAMS_$*),$(DESIGN_F))

# Every test runs once, under the simulator that is cheaper for it: the tests of CI_SIM2_TESTS under the
# default simulator and every other test under Verilator with coverage, whose runs give the coverage step
# its data. `make regress` runs each test under the other simulator. SIM given to make (make test
# SIM=verilator) runs every test under that simulator instead, without coverage.
include dv/ci_sim.mk
SIM_GIVEN = $(filter command environment,$(firstword $(origin SIM)))
ci_verilator_tests = $(filter-out $(CI_SIM2_TESTS),$(1))
ci_sim2_tests = $(filter $(CI_SIM2_TESTS),$(1))

# The longest runs start first, so the run does not end waiting on one of them. A Verilator build of the
# whole design compiles one at a time, so the first tests of the minimum and maximum builds start after
# the unit tests and the other top-level tests of those builds last, so that none of them holds a job
# while it waits for its build. A unit test that runs another test's build starts a few jobs after it.
SLOW_TESTS = top_meter_rate egress top_stream_table egress_seed21 top_min_stream_stash \
  top_stream_command_bounds top_bank_admission top_stream_gate_time_change top_random_init top_line_rate \
  top_no_buffer buffer sched egress_4p buffer4 top_stream_gate_all top_express_busy_banks top_sched_gates
TOP_BUILDERS = top_min_regression top_max_regression
TEST_ORDER = $(filter $(TESTS),$(SLOW_TESTS)) $(filter-out $(SLOW_TESTS) top_%,$(TESTS)) \
  $(filter $(TESTS),$(TOP_BUILDERS)) $(filter-out $(SLOW_TESTS) $(TOP_BUILDERS),$(filter top_%,$(TESTS)))
test_spec = $(1):$(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))

# figures of the design merged over every test with coverage data, and the count of every cover point
COVERAGE_BUILD = $(TEST_BUILD)/coverage
COVERAGE_TARGET = 90
COVERAGE_EXCLUSIONS = dv/coverage_exclusions.txt
COVERAGE_ENV = COVERAGE_ARGS="SIM=verilator COVERAGE=1 TEST_BUILD=$(COVERAGE_BUILD)" \
  COVERAGE_LOG_DIR=$(COVERAGE_BUILD)/test COVERAGE_TIMEOUT_SCALE=3
COVERAGE_SPECS = $(foreach t,$(call ci_verilator_tests,$(TEST_ORDER)),coverage/$(call test_spec,$(t)))
SIM2_SPECS = $(foreach t,$(call ci_sim2_tests,$(TEST_ORDER)),$(call test_spec,$(t)))

# the test step's pool: the coverage runs, with the proof jobs after the longest of them when formal is
# asked in the same call, and the default simulator's runs after the unit tests under coverage
COVERAGE_LEAD = $(words $(call ci_verilator_tests,$(filter $(TESTS),$(SLOW_TESTS))))
CI_POOL_SPECS = $(wordlist 1,$(COVERAGE_LEAD),$(COVERAGE_SPECS)) $(if $(FORMAL_POOLED),$(FORMAL_SPECS)) \
  $(SIM2_SPECS) $(wordlist $(words x $(wordlist 1,$(COVERAGE_LEAD),$(COVERAGE_SPECS))),$(words $(COVERAGE_SPECS)),$(COVERAGE_SPECS))
GIVEN_POOL_SPECS = $(call test_spec,$(firstword $(TEST_ORDER))) $(if $(FORMAL_POOLED),$(FORMAL_SPECS)) \
  $(foreach t,$(wordlist 2,$(words $(TEST_ORDER)),$(TEST_ORDER)),$(call test_spec,$(t)))
TESTED_WITH_COVERAGE = $(and $(filter test,$(MAKECMDGOALS)),$(if $(SIM_GIVEN),,x))

test:
ifeq ($(SIM_GIVEN),)
	@TEST_SIM=sim2 TEST_LOG_DIR=$(TEST_BUILD)/test $(COVERAGE_ENV) dv/scripts/run_tests \
	  $(if $(filter file,$(origin TESTS)),--all) $(CI_POOL_SPECS)
else
	@TEST_SIM=$(SIM) TEST_LOG_DIR=$(TEST_BUILD)/test dv/scripts/run_tests \
	  $(if $(filter file,$(origin TESTS)),--all) $(GIVEN_POOL_SPECS)
endif

coverage:
	@$(if $(TESTED_WITH_COVERAGE),tests=0,$(COVERAGE_ENV) TEST_LOG_DIR=$(COVERAGE_BUILD)/test dv/scripts/run_tests \
	  $(COVERAGE_SPECS); tests=$$?); \
	  $(CHECK) coverage dv/scripts/coverage_report $(COVERAGE_BUILD) $(COVERAGE_TARGET) $(COVERAGE_EXCLUSIONS); report=$$?; \
	  cat build/check/coverage.log; \
	  $(CHECK) cover-points dv/scripts/cover_points $(COVERAGE_BUILD) $(RTL_DIR)/check; points=$$?; \
	  cat build/check/cover-points.log; [ $$tests -eq 0 ] && [ $$report -eq 0 ] && [ $$points -eq 0 ]

# every test under the simulator that CI does not run it under, outside CI; the tests of the Verilator
# check build exist to run the default build under Verilator, so they have no run here
REGRESS_BUILD = $(TEST_BUILD)/regress
REGRESS_SPECS = $(foreach t,$(filter-out $(TOP_CHECK_TESTS),$(TEST_ORDER)),\
  $(if $(filter $(t),$(CI_SIM2_TESTS)),verilator/)$(call test_spec,$(t)))

.PHONY: regress
regress:
	@TEST_SIM=sim2 TEST_LOG_DIR=$(REGRESS_BUILD)/test VERILATOR_ARGS="SIM=verilator TEST_BUILD=$(REGRESS_BUILD)" \
	  TEST_ARGS="TEST_BUILD=$(REGRESS_BUILD)" dv/scripts/run_tests $(if $(filter file,$(origin TESTS)),--all) $(REGRESS_SPECS)

# With test and formal in one call, the proof jobs join the test step's pool after its longest tests,
# so that the longest proofs do not run alone at the end. Each has a minute beyond its own limit.
FORMAL_POOLED = $(and $(filter test,$(MAKECMDGOALS)),$(filter formal,$(MAKECMDGOALS)))
FORMAL_SPECS = $(foreach j,$(FORMAL_JOBS),make/formal-$(j):$(shell expr $(FORMAL_TIME_LIMIT) + 60))

# one proof job a property group, named SBYFILE-TASK
FORMAL_DIR = dv/formal
# the longest jobs first, so the run does not end waiting on one of them
FORMAL_JOBS = ingress_arb-ports8 egress_queue-desc8 buf_free-cells4 egress_read_count-cells4 ingress_arb-ports4 \
  meter_update-forward buf_line-ports8 egress_queue-desc4 egress_desc_free-desc8 buf_line-ports4 \
  meter_update-medium ingress_depth-ports8 frer_recovery-hist4 frer_recovery-hist2 buf_arb-ports8 \
  buf_arb-ports4 buf_line-host8 buf_line-host4 ingress_depth-ports4 egress_desc_free-desc4 meter_update-narrow
FORMAL_TIME_LIMIT ?= 900
FORMAL_PARALLEL ?= $(shell nproc)

.PHONY: formal
formal:
	@$(if $(FORMAL_POOLED),true,$(MAKE) --no-print-directory -j$(FORMAL_PARALLEL) $(addprefix formal-,$(FORMAL_JOBS)))

formal-%:
	@$(CHECK) formal-$* $(FORMAL_DIR)/run $(FORMAL_DIR)/$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) $(abspath $(TEST_BUILD)/formal/$*) $(FORMAL_TIME_LIMIT)

mutants:
	@dv/scripts/mutants_run

mutant-proofs:
	@dv/scripts/mutants_prove

SYNTH_DIR = $(TEST_BUILD)/synth
CLOCK_PERIOD_PS = 2560

synth:
	@mkdir -p $(SYNTH_DIR)
	@$(CHECK) synth sh -c '$(call synth_run_margin,$(SYNTH_DIR),syn/nt_bridge_synth.sdc,$(TOP),$(PARAMS_default))'
	@$(CHECK) synth-timing $(call synth_summary,$(SYNTH_DIR),$(CLOCK_PERIOD_PS)) && \
	  cat build/check/synth-timing.log

# layout of every unit at the sizes of syn/pnr/units.mk, one unit at a time (PNR_UNITS=name.. for a
# subset); each unit is synthesized, placed and routed by the flow scripts, and its reports are read
# even when the flow stops, so a unit's DRC count shows. The flow scripts name some outputs of a stage
# only as files that its script writes, so their make runs one job at a time; make -j then lays out
# several units at once.
include syn/pnr/units.mk
PNR_BUILD = $(TEST_BUILD)/pnr
PNR_CORES ?= 4
pnr_flow = $(MAKE) -j1 --no-keep-going --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) PNR_UNIT=$(1) WORK_HOME=$(abspath $(PNR_BUILD)/$(1)) \
  PNR_NETLIST=$(abspath $(PNR_BUILD)/$(1)/$(PNR_TOP_$(1)).v) OPENROAD_EXE=$(PNR_OPENROAD) NUM_CORES=$(PNR_CORES)

# The own logic of a composite module: its synthesized netlist, kept as TOP.boxed.v, loses the instances
# of its children, whose pins become ports (syn/pnr/body_netlist); the map puts them back for pnr-eq.
# The cells' pin directions come from the Liberty files that synthesis read, which it lists in liberty.txt.
pnr_body_file = $(PNR_BUILD)/$(1)/$(PNR_TOP_$(1))$(2)
pnr_body = sh -c 'mv $(call pnr_body_file,$(1),.v) $(call pnr_body_file,$(1),.boxed.v) && \
  syn/pnr/body_netlist split $(PNR_TOP_$(1)) $(call pnr_body_file,$(1),.boxed.v) \
  $(call pnr_body_file,$(1),.ref.v.boxes) $(call pnr_body_file,$(1),.v) $(call pnr_body_file,$(1),.body.json) \
  $$(cat $(PNR_BUILD)/$(1)/liberty.txt)'

.PHONY: pnr
pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	@rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$*
	@$(CHECK) pnr-$*-synth sh -c '$(if $(PNR_BOXES_$*),SYNTH_BOXES="$(PNR_BOXES_$*)" SYNTH_KEEP="$(PNR_KEEP_$*)") \
	  $(call synth_run,$(PNR_BUILD)/$*,syn/pnr/synth.sdc,$(PNR_TOP_$*),$(PNR_PARAMS_$*))'
	$(if $(PNR_BOXES_$*),@$(CHECK) pnr-$*-body $(call pnr_body,$*))
	@$(CHECK) pnr-$*-flow $(call pnr_flow,$*); flow=$$?; \
	  $(CHECK) pnr-$*-corners sh -c '$(call pnr_flow,$*) GUI_TIMING=1 open_6_final.odb \
	  <syn/pnr/corners.tcl >$(PNR_BUILD)/$*/corners.log 2>&1'; \
	  $(CHECK) pnr-$*-report syn/pnr/report $(PNR_BUILD)/$* $*; report=$$?; \
	  cat build/check/pnr-$*-report.log; [ $$flow -eq 0 ] && [ $$report -eq 0 ]

# the routed netlist of each unit proved equal to its RTL, after make pnr, guided by the stages that
# its synthesis wrote
.PHONY: pnr-eq
pnr-eq: $(addprefix pnr-eq-,$(PNR_UNITS))

pnr_final = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v

pnr-eq-%:
	$(if $(PNR_BOXES_$*),@$(CHECK) pnr-eq-$*-restore syn/pnr/body_netlist restore \
	  $(call pnr_body_file,$*,.body.json) $(call pnr_final,$*) $(call pnr_body_file,$*,.restored.v))
	@$(CHECK) pnr-eq-$* $(if $(PNR_BOXES_$*),env PNR_EQ_BOXES="$(PNR_BOXES_$*)") \
	  $(call pnr_equivalence,$(PNR_BUILD)/$*/eq,$(PNR_TOP_$*),$(if $(PNR_BOXES_$*), \
	  $(call pnr_body_file,$*,.restored.v),$(call pnr_final,$*)),$(PNR_BUILD)/$*/stages,$(PNR_PARAMS_$*))

# Netlist checks. The synthesized transparent clock stage runs its unit test in place of the RTL, and the
# synthesized four-port build starts from unknown values in the four-state simulator and must leave reset
# with every control output known.
NETLIST_BUILD = $(TEST_BUILD)/netlist
NETLIST_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: netlist-test netlist-xstart
netlist-test:
	@rm -rf $(NETLIST_BUILD)/tc_patch && mkdir -p $(NETLIST_BUILD)/tc_patch
	@$(CHECK) netlist-test-synth sh -c '$(call synth_run,$(NETLIST_BUILD)/tc_patch,syn/pnr/synth.sdc,nt_tc_patch,)'
	@sed 's/^module nt_tc_patch(/module nt_tc_patch_gates(/' $(NETLIST_BUILD)/tc_patch/nt_tc_patch.v \
	  >$(NETLIST_BUILD)/tc_patch/gates.v
	@$(CHECK) netlist-test sh -c '$(SIM2_VERILATE) $(UNIT_FLAGS) $(LINT_CFG) --top-module tb_nt_tc_patch \
	  -Mdir $(NETLIST_BUILD)/tc_patch/obj $(tc_patch_FLAGS) -f $(RTL_DIR)/pkg/pkg.f -f $(RTL_DIR)/if/if.f \
	  -f $(RTL_DIR)/common/common.f -f $(RTL_DIR)/mac/mac.f syn/netlist/nt_tc_patch.sv syn/netlist/nt_tc_bind.sv \
	  $(NETLIST_BUILD)/tc_patch/gates.v $(NETLIST_CELLS) dv/unit/tc_patch/tb_nt_tc_patch.sv dv/unit/mac/tb_crc32.cpp \
	  && $(NETLIST_BUILD)/tc_patch/obj/Vtb_nt_tc_patch $(call unit_run_args,tc_patch)'

netlist-xstart:
	@rm -rf $(NETLIST_BUILD)/xstart && mkdir -p $(NETLIST_BUILD)/xstart
	@$(CHECK) netlist-xstart-synth sh -c '$(call synth_run,$(NETLIST_BUILD)/xstart,syn/nt_bridge_synth.sdc,$(TOP),$(PARAMS_min))'
	@$(CHECK) netlist-xstart $(call netlist_xsim,tb_nt_bridge_xstart,$(RTL_DIR)/macro/fakeregfile_128x64.sv \
	  $(NETLIST_BUILD)/xstart/$(TOP).v $(NETLIST_CELLS) syn/netlist/tb_nt_bridge_xstart.sv)

model:
	@$(MAKE) --no-print-directory -C model

clean:
	rm -rf build
