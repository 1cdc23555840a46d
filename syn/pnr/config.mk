# the unit, its top and its size come from units.mk by PNR_UNIT
include $(dir $(DESIGN_CONFIG))units.mk
PNR_UNIT ?= time

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP_$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# the netlist comes from the project's synthesis, so the flow's own synthesis step only copies it
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)

# register file macros behind nt_ram_1r1w; they have one corner of timing, read at both
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl

# timed at the slow and the fast corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = $(PNR_UTIL_$(PNR_UNIT))
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),0)
export PNR_NEIGHBOUR_LATENCY = $(or $(PNR_NEIGHBOUR_LATENCY_$(PNR_UNIT)),0)
export PNR_PORT_HOLD_MARGIN = $(or $(PNR_PORT_HOLD_MARGIN_$(PNR_UNIT)),0)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))port_hold.tcl
export PNR_SETUP_MARGIN = $(or $(PNR_SETUP_MARGIN_$(PNR_UNIT)),0)
export PNR_HOLD_BUFFER_PERCENT = $(or $(PNR_HOLD_BUFFER_PERCENT_$(PNR_UNIT)),0)
export PNR_TREE_SKEW = $(or $(PNR_TREE_SKEW_$(PNR_UNIT)),0)
export PNR_EDGE_PINS = $(PNR_EDGE_PINS_$(PNR_UNIT))
export PNR_EDGE_MACROS = $(PNR_EDGE_MACROS_$(PNR_UNIT))
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pins.tcl
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))pre_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))repair.tcl
# a unit's ports are its buses to the neighbours, thousands of them, so they take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
# timing repaired again on the routed wires (tools/pnr_route_repair.tcl), with the hold margin of the
# earlier repairs, which the flow takes away from the routing stage
export PNR_ROUTE_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)
export POST_DETAIL_ROUTE_TCL = $(abspath $(dir $(DESIGN_CONFIG))../../tools/pnr_route_repair.tcl)
