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
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE =

# MACROS
GPF_MACROS = fakeregfile_128x64 fakeregfile_64x64
GPF_MACRO_LIBS = $(foreach m,$(GPF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(GPF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(GPF_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# HARD BLOCKS
# scripts/pnr.sh sets BLOCK. The assembly takes each block of GPF_HARD_BLOCKS
# as a macro from its routed abstract LEF and the timing model that pnr.sh
# writes for each corner.
ifneq ($(BLOCK),)
GPF_HARD_BLOCKS ?= $(if $(filter gpf_top,$(BLOCK)),gpf_puppi_cone gpf_had_linker gpf_em_linker \
  gpf_pf_arbiter gpf_sorter gpf_regionizer gpf_regs)
GPF_MODELS = $(foreach b,$(GPF_HARD_BLOCKS),$(WORK_HOME)/abstract/$(b))
export ADDITIONAL_LEFS += $(foreach b,$(GPF_HARD_BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(b)/$(FLOW_VARIANT)/$(b).lef)
export ADDITIONAL_LIBS += $(addsuffix _WC.lib,$(GPF_MODELS))
# Synthesis takes the ports of a block from its model. Its RTL stays out,
# because read_slang hands every parameter, localparam and genvar of a module
# it knows to the black-box instance, and a model has no parameters.
export VERILOG_FILES := $(filter-out $(addprefix $(GPF_ROOT)/rtl/,$(addsuffix .sv,$(GPF_HARD_BLOCKS))),$(VERILOG_FILES))
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(GPF_MACRO_LIBS) $(addsuffix _WC.lib,$(GPF_MODELS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(GPF_MACRO_LIBS) $(addsuffix _BC.lib,$(GPF_MODELS))

# PLACEMENT AND ROUTING
ifneq ($(BLOCK),)
export SYNTH_HIERARCHICAL = 0
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP = 1
export PRE_FLOORPLAN_TCL = $(GPF_ROOT)/syn/unbuffered_reset.tcl
export PRE_GLOBAL_PLACE_TCL = $(GPF_ROOT)/syn/unbuffered_reset.tcl
endif

# A block routes up to M6 and has its power pins on M6, so the assembly can
# route over it on M7 and feed its grid from there.
ifneq ($(BLOCK),)
ifeq ($(GPF_HARD_BLOCKS),)
export MAX_ROUTING_LAYER = M6
else
export PDN_TCL = $(GPF_ROOT)/syn/pdn_top.tcl
export MACRO_PLACE_HALO = 6 6
# The routability loop of global placement inflates the flat cells, which fill
# a few percent of the core, and after 42 rounds it still estimated a congestion
# of 1.3. It is switched off, and global route reports the overflow instead.
export GPL_ROUTABILITY_DRIVEN = 0
# The clock tree groups up to four blocks on one leaf across 200 um by default,
# which put 2.9 ns of latency and a 6 ns slew on the block clock pins. Pairs of
# blocks within 30 um bring the worst block latency down to 1.5 ns. A single
# block per leaf (size 1) crashes clock tree synthesis.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
  -macro_clustering_max_diameter 30
endif
endif
