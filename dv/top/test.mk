TOP_BUILD = $(TEST_BUILD)/top/$(SIM)
TOP_CONFIGS = default min max
TOP_JOBS ?= $(shell nproc)

TOP_SOURCES = $(abspath $(wildcard dv/harness/*.cpp dv/model/*.cpp dv/top/*.cpp dv/tests/cases/top/*.cpp))
TOP_DEPENDS = $(TOP_SOURCES) $(wildcard dv/harness/*.h dv/harness/*.sv dv/model/*.h dv/top/*.h dv/tests/cases/top/*.h) \
  $(wildcard $(RTL_DIR)/*/*.sv $(RTL_DIR)/*/*.f $(RTL_DIR)/*.f) dv/top/test.mk

# -O1 on the evaluation code and -O0 on the rest cut the compile to a quarter of -Os for 20% more run time;
# the builds that run few short tests are compiled at -O0, which runs five times slower but compiles faster.
# Under coverage the minimum build runs seven tests of over 500,000 cycles, so it is compiled as the default.
TOP_OPT_O0 = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
TOP_OPT_default ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TOP_OPT_min ?= $(if $(filter 1,$(COVERAGE)),$(TOP_OPT_default),$(TOP_OPT_O0))
TOP_OPT_max ?= $(TOP_OPT_O0)
TOP_CFLAGS = -std=c++17 $(addprefix -I,$(abspath dv/harness dv/model dv/top dv/tests/cases/top))
TOP_FLAGS = --cc --exe --build --assert $(COVERAGE_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module tb_nt_bridge -o Vtb_nt_bridge \
  -LDFLAGS -lz

top_ports = $(patsubst NUM_PORTS=%,%,$(filter NUM_PORTS=%,$(PARAMS_$(1))))
top_param = $(patsubst $(2)=%,%,$(filter $(2)=%,$(PARAMS_$(1))))
top_defines = -DNT_NUM_PORTS=$(call top_ports,$(1)) $(foreach p,STREAM_TABLE_SIZE METER_COUNT FRER_HISTORY GCL_DEPTH,\
  -DNT_$(p)=$(call top_param,$(1),$(p)))

# $(call top_build_rule,NAME,BUILD,COMPILER,FLAGS)
define top_build_rule
$$(call top_dir,$(1))/Vtb_nt_bridge: $$(TOP_DEPENDS)
	@mkdir -p $$(call top_dir,$(1))
	@printf '%s\n' $$(foreach m,$$(BIND_TOPS),'$$(m) $$(m)_inst ();') >$$(call top_dir,$(1))/bind_instances.svh
	$(3) $$(TOP_FLAGS) $(4) -MAKEFLAGS "$$(TOP_OPT_$(1))" -Mdir $$(call top_dir,$(1)) -j $$(TOP_JOBS) $$(LINT_CFG) \
	  $$(addprefix -G,$$(PARAMS_$(2))) -I$$(call top_dir,$(1)) \
	  -CFLAGS "$$(TOP_CFLAGS) $$(call top_defines,$(2))" \
	  -f $$(DESIGN_F) -f $$(CHECK_F) dv/harness/tb_nt_bridge.sv $$(TOP_SOURCES)

.PHONY: top-build-$(1)
top-build-$(1): $$(call top_dir,$(1))/Vtb_nt_bridge
endef

top_dir = $(or $(TOP_DIR_$(1)),$(TOP_BUILD)/$(1))

$(foreach c,$(TOP_CONFIGS),$(eval $(call top_build_rule,$(c),$(c),$(sim_compiler_$(SIM)))))

# The check build is the default build under Verilator, which its tests use whatever the simulator, so
# under Verilator they run on the default build.
ifeq ($(SIM),verilator)
top_name = $(patsubst check,default,$(1))
else
top_name = $(1)
TOP_OPT_check ?= $(TOP_OPT_O0)
$(eval $(call top_build_rule,check,default,verilator))
endif

# Builds are shared by the tests of one build, so a lock keeps parallel tests from compiling twice. A
# Verilator build of the whole design takes about a gigabyte for each compile job, so a second lock lets
# one Verilator build compile at a time; a build that is up to date does not wait for it.
TOP_COMPILE_LOCK = build/top-compile.lock
top_verilator = $(or $(filter verilator,$(SIM)),$(filter check,$(1)))
top_lock = mkdir -p $(call top_dir,$(1)) && flock $(call top_dir,$(1)).lock \
  $(if $(call top_verilator,$(1)),sh -c '$(MAKE) --no-print-directory -q top-build-$(1) || \
  flock $(TOP_COMPILE_LOCK) $(MAKE) --no-print-directory top-build-$(1)',$(MAKE) --no-print-directory top-build-$(1))

# $(call top_test,NAME,BUILD DIR,TEST,SEED,TIMEOUT)
define top_test
TESTS += top_$(1)
$(if $(filter check,$(2)),TOP_CHECK_TESTS += top_$(1))
top_$(1)_TIMEOUT = $(5)
.PHONY: test-top_$(1)
test-top_$(1):
	@$$(call top_lock,$$(call top_name,$(2)))
	@mkdir -p $$(call top_out,$(1),$(2))
	$$(call top_dir,$$(call top_name,$(2)))/Vtb_nt_bridge +test=$(3) +seed=$(4) +out=$$(call top_out,$(1),$(2)) \
	  +verilator+seed+$(4) +verilator+rand+reset+2
endef

top_out = $(TEST_BUILD)/top_$(1)

$(eval $(call top_test,line_rate,default,line_rate,11,2400))
$(eval $(call top_test,latency,default,latency,12,2400))
$(eval $(call top_test,forwarding,default,forwarding,13,2400))
$(eval $(call top_test,vlan,default,vlan,14,2400))
$(eval $(call top_test,host,default,host,15,2400))
$(eval $(call top_test,rx_errors,default,rx_errors,16,2400))
$(eval $(call top_test,runt_storm,default,runt_storm,17,2400))
$(eval $(call top_test,link_fault,default,link_fault,19,2400))
$(eval $(call top_test,priority,default,priority,20,2400))
$(eval $(call top_test,arbitration,default,arbitration,23,2400))
$(eval $(call top_test,reset,default,reset,18,2400))
$(eval $(call top_test,random_init,check,random_init,1234567,2400))
$(eval $(call top_test,min_regression,min,regression,21,2400))
$(eval $(call top_test,max_regression,max,regression,22,2400))
$(eval $(call top_test,verilator_smoke,check,smoke,31,1800))
$(eval $(call top_test,stream_id,default,stream_id,41,2400))
$(eval $(call top_test,stream_table,default,stream_table,42,2400))
$(eval $(call top_test,stream_filter,default,stream_filter,43,2400))
$(eval $(call top_test,stream_gate,default,stream_gate,44,2400))
$(eval $(call top_test,stream_gate_all,default,stream_gate_all,45,2400))
$(eval $(call top_test,meter,default,meter,46,2400))
$(eval $(call top_test,meter_rate,default,meter_rate,47,2400))
$(eval $(call top_test,frer,default,frer,48,2400))
$(eval $(call top_test,stream_reset,default,stream_reset,49,2400))
$(eval $(call top_test,min_stream,min,stream_regression,50,2400))
$(eval $(call top_test,max_stream,max,stream_regression,51,2400))
$(eval $(call top_test,min_stream_table,min,stream_table,52,2400))
$(eval $(call top_test,stream_verilator,check,stream_regression,53,2400))

# MAC merge and egress scheduler
$(eval $(call top_test,mm_link,default,mm_link,41,900))
$(eval $(call top_test,mm_verify,default,mm_verify,42,900))
$(eval $(call top_test,mm_verify_timeout,default,mm_verify_timeout,47,900))
$(eval $(call top_test,mm_rx_errors,default,mm_rx_errors,43,900))
$(eval $(call top_test,mm_tx_fault,default,mm_tx_fault,44,900))
$(eval $(call top_test,mm_preempt_delay,default,mm_preempt_delay,45,900))
$(eval $(call top_test,mm_min_fragment,default,mm_min_fragment,46,900))
$(eval $(call top_test,sched_gates,default,sched_gates,51,900))
$(eval $(call top_test,sched_r1,default,sched_r1,52,900))
$(eval $(call top_test,sched_s3,default,sched_s3,53,900))
$(eval $(call top_test,sched_time_jump,default,sched_time_jump,54,900))
$(eval $(call top_test,sched_cbs,default,sched_cbs,55,900))
$(eval $(call top_test,sched_priority,default,sched_priority,56,900))
$(eval $(call top_test,sched_hold,default,sched_hold,57,900))
$(eval $(call top_test,sched_overrun,default,sched_overrun,58,900))
$(eval $(call top_test,egress_reset,default,egress_reset,59,900))
$(eval $(call top_test,min_egress_regression,min,egress_regression,61,2400))
$(eval $(call top_test,max_egress_regression,max,egress_regression,62,2400))

# egress corrections: start permit, R-TAG strip at line rate, lists after a time change, admin read-back
$(eval $(call top_test,line_rate_rtag,default,line_rate_rtag,63,900))
$(eval $(call top_test,sched_time_swap,default,sched_time_swap,64,900))
$(eval $(call top_test,sched_permit,default,sched_permit,65,900))
$(eval $(call top_test,sched_gcl_readback,default,sched_gcl_readback,66,900))
$(eval $(call top_test,min_line_rate_rtag,min,line_rate_rtag,67,900))

# express latency with busy banks
$(eval $(call top_test,express_busy_banks,default,express_busy_banks,71,2400))

# statistics read while they move
$(eval $(call top_test,stats,default,stats,72,2400))
$(eval $(call top_test,no_buffer,default,no_buffer,73,2400))

# bank admission and reassembly drops
$(eval $(call top_test,bank_admission,default,bank_admission,81,2400))
$(eval $(call top_test,reassembly_drops,default,reassembly_drops,82,2400))

# one-step transparent clock
$(eval $(call top_test,tc,default,tc,71,900))
$(eval $(call top_test,tc_s4,default,tc_s4,72,900))
$(eval $(call top_test,tc_udp,default,tc_udp,73,900))
$(eval $(call top_test,tc_preempt,default,tc_preempt,74,900))
$(eval $(call top_test,tc_rtag,default,tc_rtag,77,900))
$(eval $(call top_test,tc_verilator,check,tc_udp,75,900))
$(eval $(call top_test,min_tc,min,tc_udp,76,900))

# per-stream bounds under full load: family copies, individual recovery counters, table commands and reset
# timeouts, the stash drain, and stream gates placed again after a time change
$(eval $(call top_test,frer_family_copy,default,frer_family_copy,91,900))
$(eval $(call top_test,frer_individual_counters,default,frer_individual_counters,92,900))
$(eval $(call top_test,stream_command_bounds,default,stream_command_bounds,93,900))
$(eval $(call top_test,min_stream_stash,min,stream_stash_drain,94,900))
$(eval $(call top_test,stream_gate_time_change,default,stream_gate_time_change,95,900))

# corner cases: an S-tag alone, a gate change at a frame's last beat, recovery across the sequence number wrap,
# and a reset under multicast followed by traffic through every cell
$(eval $(call top_test,vlan_stag,default,vlan_stag,101,900))
$(eval $(call top_test,sched_gate_frame_end,default,sched_gate_frame_end,102,900))
$(eval $(call top_test,frer_wrap,default,frer_wrap,103,900))
$(eval $(call top_test,reset_multicast,default,reset_multicast,104,2400))

# cases of the protocol models: a respond after a verify timeout and to the last attempt, an express frame behind a
# whole preemptable frame after a failed verification, mPackets lost on the line, and frames of one recovery
# function picked one to five cycles apart
$(eval $(call top_test,mm_verify_window,default,mm_verify_window,111,900))
$(eval $(call top_test,mm_failed_express,default,mm_failed_express,112,900))
$(eval $(call top_test,mm_lost_frame,default,mm_lost_frame,113,900))
$(eval $(call top_test,frer_back_to_back,default,frer_back_to_back,114,900))

# egress rules at the port
$(eval $(call top_test,link_fault_discard,default,link_fault_discard,121,900))
$(eval $(call top_test,guard_band_permit,default,guard_band_permit,122,900))
$(eval $(call top_test,guard_band_preempt,default,guard_band_preempt,124,900))
$(eval $(call top_test,desc_count,default,desc_count,123,900))

# port, transparent clock and recovery rules
$(eval $(call top_test,reset_one_cycle,default,reset_one_cycle,131,900))
$(eval $(call top_test,tc_cut_ptp,default,tc_cut_ptp,132,900))
$(eval $(call top_test,frer_match_history,default,frer_match_history,133,900))

# rewrite the scapy frame sets under dv/tests/cases/top
TOP_VENV = $(TOP_BUILD)/venv
.PHONY: top-frames
top-frames:
	@test -x $(TOP_VENV)/bin/python || python3 -m venv $(TOP_VENV)
	$(TOP_VENV)/bin/python -m pip install -q scapy==2.8.0
	$(TOP_VENV)/bin/python dv/tests/cases/top/gen_frames.py
	$(TOP_VENV)/bin/python dv/tests/cases/top/gen_stream_frames.py
