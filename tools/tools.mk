# synthesis lint: $(call synth_lint,TOP,NAME=VALUE..,FILE_LIST)
# refuses latches, combinational loops, undriven and multiply driven nets
synth_lint = gatesyn lint --top $(1) --rules chip --no-latches $(addprefix -G ,$(2)) -f $(3)

# simulator taking Verilator's options, for SIM=sim2, the second simulator
SIM2_VERILATE = tools/sim2_verilate


# synthesis at the slow corner with the macros as black boxes, and its summary
#   $(call synth_run,OUT_DIR,SDC,TOP,NAME=VALUE..)   $(call synth_summary,OUT_DIR,PERIOD_PS)
SYNTH_THREADS ?= $(shell nproc)
synth_run = gatesyn tools/synth.tcl $(1) $(DESIGN_F) $(2) $(SYNTH_THREADS) $(3) $(4) >$(1)/synth.log 2>&1
# the same for the whole design, aimed at 96% of the period (about 100 ps of slack on every path)
synth_run_margin = SYNTH_AIM=0.96 $(synth_run)

# the router, run by the OpenROAD flow scripts in place of openroad
PNR_OPENROAD = $(shell command -v laypnr)
synth_summary = tools/synth_summary $(1) $(2)

# equivalence of a routed netlist with its RTL: $(call pnr_equivalence,DIR,TOP,NETLIST,STAGES,NAME=VALUE..)
pnr_equivalence = tools/pnr_equivalence $(1) $(2) $(3) $(4) $(DESIGN_F) $(5)

# four-state simulation of a netlist with the kit's cell models, their timing paths off:
#   $(call netlist_xsim,TOP,FILES..)
netlist_xsim = poppy sim --top $(1) --timescale 1ns/1ps -nospecify $(2)
