export DESIGN_NAME = gpf_top
export DESIGN_NICKNAME = gpf_top
export PLATFORM = asap7

# SOURCES
GPF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
GPF_FILELIST := $(shell sed -e 's|//.*||' $(GPF_ROOT)/rtl/gpf_syn.f)

export VERILOG_FILES = $(addprefix $(GPF_ROOT)/,$(filter %.sv %.v,$(GPF_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(GPF_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(GPF_FILELIST))))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(GPF_FILELIST)))
export SDC_FILE = $(GPF_ROOT)/syn/constraints.sdc

# SYNTHESIS
# The instance keeps its hierarchy, so that make synth gives cells per unit
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE =

# MACROS
# The register files of gpf_ram_1r1w are the platform's fake register files
GPF_MACROS = fakeregfile_128x64 fakeregfile_64x64
GPF_MACRO_LIBS = $(foreach m,$(GPF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(GPF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(GPF_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(GPF_MACRO_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(GPF_MACRO_LIBS)

# PLACEMENT AND ROUTING OF ONE UNIT
# A unit is synthesized flat. rst_ni stays unbuffered until the resizer runs
# after global placement, so recovery and removal are off until then
# (unbuffered_reset.tcl). Routing stops at M6.
ifneq ($(BLOCK),)
export SYNTH_HIERARCHICAL = 0
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# A unit whose pins need more perimeter than 45% gives gets its own figure
GPF_UTILIZATION_gpf_puppi_vertex = 25
# The word store is two register-file macros and a few hundred cells, and at
# 45% its core is lower than a macro with its halo
GPF_UTILIZATION_gpf_cand_store = 25
# The link buffer unit is one register-file macro and about 1,300 cells, so
# at 45% its core is lower than the macro with its halo
GPF_UTILIZATION_gpf_spy_link = 35
export CORE_UTILIZATION ?= $(or $(GPF_UTILIZATION_$(BLOCK)),45)

# Outputs are held 62 ps past the neighbour edge, so units with shallow clock
# trees need hold buffers on their outputs. The repair works on estimated
# wires, and output wires came out up to 21 ps faster after detailed routing,
# so it aims 30 ps past zero.
# The clock trees of the cadence, the word store and the link receiver are
# far below the neighbour clock's 125 ps, and their repair aims 20 ps past
# zero.
GPF_HOLD_MARGIN_gpf_cadence = 20
GPF_HOLD_MARGIN_gpf_cand_store = 20
GPF_HOLD_MARGIN_gpf_link_rx = 20
export HOLD_SLACK_MARGIN = $(or $(GPF_HOLD_MARGIN_$(BLOCK)),30)
# Hold buffers on most output bits take more than the resizer's default cap
# of 20% of a unit's instances, so each timing repair may add up to 50%, and
# 60% in the small units (hold_buffers.tcl). Reaching the cap stops the flow.
# The link receiver has about 200 output bits on about 900 cells and needs
# about 1,000 hold buffers, more than the resizer's largest cap of 100%, so
# its repair runs a second pass where the first stops at the cap.
GPF_BUFFER_PERCENT_gpf_cadence = 60
GPF_BUFFER_PERCENT_gpf_cand_store = 60
GPF_BUFFER_PERCENT_gpf_link_rx = 100
export GPF_BUFFER_PERCENT = $(or $(GPF_BUFFER_PERCENT_$(BLOCK)),50)
GPF_REPAIR_PASSES_gpf_link_rx = 2
export GPF_REPAIR_PASSES = $(or $(GPF_REPAIR_PASSES_$(BLOCK)),1)
export PRE_CTS_TCL = $(GPF_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GPF_ROOT)/syn/hold_buffers.tcl
# The region store's bank logic has a few nets of twenty loads, which the
# resizer leaves within a few ps of the slew limit on estimated wires and
# routing pushes over it, so its repair aims 10% below the limit.
GPF_SLEW_MARGIN_gpf_region_store = 10
ifneq ($(GPF_SLEW_MARGIN_$(BLOCK)),)
export SLEW_MARGIN = $(GPF_SLEW_MARGIN_$(BLOCK))
endif
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP = 1
export PRE_FLOORPLAN_TCL = $(GPF_ROOT)/syn/unbuffered_reset.tcl
export PRE_GLOBAL_PLACE_TCL = $(GPF_ROOT)/syn/unbuffered_reset.tcl
export MAX_ROUTING_LAYER = M6
endif
