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
# as a macro, from the abstract LEF and the timing model per corner that
# pnr.sh unpacks into $(WORK_HOME)/abstract from the block's files under
# syn/blocks.
ifneq ($(BLOCK),)
GPF_HARD_BLOCKS ?= $(if $(filter gpf_top,$(BLOCK)),gpf_puppi_cone gpf_had_linker gpf_em_linker \
  gpf_pf_arbiter gpf_sorter gpf_regionizer gpf_regs)
GPF_MODELS = $(foreach b,$(GPF_HARD_BLOCKS),$(WORK_HOME)/abstract/$(b))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(GPF_MODELS))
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
# A unit whose pins need more perimeter than 45% gives gets its own figure
GPF_UTILIZATION_gpf_puppi_vertex = 30
# The word store is two register-file macros and a few hundred cells, and at
# 45% its core is lower than a macro with its halo
GPF_UTILIZATION_gpf_cand_store = 25
export CORE_UTILIZATION ?= $(or $(GPF_UTILIZATION_$(BLOCK)),45)

# The clock trees of the cadence and the word store are 45 to 60 ps deep, far
# below the neighbour clock's 125 ps, so their outputs need hold buffers. The
# repair aims past zero because it works on estimated wires and routing adds a
# few ps.
GPF_HOLD_MARGIN_gpf_cadence = 20
GPF_HOLD_MARGIN_gpf_cand_store = 20
ifneq ($(GPF_HOLD_MARGIN_$(BLOCK)),)
export HOLD_SLACK_MARGIN = $(GPF_HOLD_MARGIN_$(BLOCK))
endif
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP = 1
export PRE_FLOORPLAN_TCL = $(GPF_ROOT)/syn/unbuffered_reset.tcl
export PRE_GLOBAL_PLACE_TCL = $(GPF_ROOT)/syn/unbuffered_reset.tcl
endif

# A block routes up to M6 and has its power pins on M6, so the assembly can
# route over it on M7 and feed its grid from there. The assembly's own
# settings are kept apart, so that tuning them leaves the block layouts
# current.
ifneq ($(BLOCK),)
ifeq ($(GPF_HARD_BLOCKS),)
export MAX_ROUTING_LAYER = M6
else
include $(GPF_ROOT)/syn/assembly.mk
endif
endif
