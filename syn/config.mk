# the project root is taken from this file's place, so pass it to the flow by absolute path
CT_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export CT_HOME ?= $(abspath $(CT_SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME ?= ct_switch
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources
CT_FILE_LIST := $(filter-out +%,$(shell cat $(CT_HOME)/rtl/ct_switch.f))
export VERILOG_FILES = $(addprefix $(CT_HOME)/,$(CT_FILE_LIST)) \
  $(CT_HOME)/rtl/ct_ram_sp_asap7.sv
export VERILOG_INCLUDE_DIRS = $(CT_HOME)/rtl
export VERILOG_DEFINES = -DCT_ASAP7 -DSYNTHESIS
export SDC_FILE = $(CT_SYN_DIR)/constraint.sdc

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# units above the platform's minimum keep size stay modules, so the report can count per unit
export SYNTH_HIERARCHICAL = 1

# adders are mapped by yosys and abc, not by the platform's adder map
export ADDER_MAP_FILE :=

# memory macros used by ct_ram_sp_asap7
CT_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(CT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
# Macros keep the platform's 10 um halo. With 2 um the repair buffers of the channels between
# macros could not be legalized in detailed placement.
export MACRO_PLACE_HALO = 10 10

# A part, laid out for another run to place as a macro, routes up to M5 and keeps its power grid
# there, so that the placing run's M6 straps can pass over it and connect to it.
CT_PART ?= 0
ifeq ($(CT_PART),1)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
# four routing layers need more room than six
export CORE_UTILIZATION = 30
endif

# units laid out in their own runs and placed here as macros, from their abstracts
CT_BLOCKS ?=
CT_BLOCK_HOME ?=
ifneq ($(strip $(CT_BLOCKS)),)
ct_block_dir = $(CT_BLOCK_HOME)/$(1)/results/asap7/$(1)/base
export SYNTH_BLACKBOXES = $(CT_BLOCKS)
# the flow cannot size a black box when it chooses the hierarchy to keep
export SYNTH_HIERARCHICAL = 0
export ADDITIONAL_LEFS += $(foreach b,$(CT_BLOCKS),$(call ct_block_dir,$(b))/$(b).lef)
export WC_LIB_FILES += $(foreach b,$(CT_BLOCKS),$(call ct_block_dir,$(b))/$(b)_WC.lib)
export BC_LIB_FILES += $(foreach b,$(CT_BLOCKS),$(call ct_block_dir,$(b))/$(b)_BC.lib)
export ADDITIONAL_GDS += $(foreach b,$(CT_BLOCKS),$(call ct_block_dir,$(b))/6_final.gds)
export PDN_TCL = $(CT_SYN_DIR)/pdn_parent.tcl
export CT_BLOCKS
endif
