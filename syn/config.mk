# ============================================================================
# config.mk
# OpenROAD flow configuration for csh_nvme on ASAP7
# ============================================================================

SYN_DIR      := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM    = asap7

# PNR_UNIT names one unit module for layout unit by unit; empty means the
# whole block, which is synthesized and timed but too large to lay out here
PNR_UNIT ?=
ifeq ($(PNR_UNIT),)
export DESIGN_NAME = csh_nvme
else
export DESIGN_NAME = $(PNR_UNIT)
endif

# A file list is read line by line, with comments dropped and nested -f lists
# expanded. The common blocks appear in several unit lists, so the result is
# sorted to drop the repeats that slang would reject as redefinitions.
flist_words = $(shell sed -e 's://.*$$::' -e 's:^[[:space:]]*-f[[:space:]]*:-f@:' $(1))
flist_files = $(foreach word,$(call flist_words,$(1)),$(if $(filter -f@%,$(word)),$(call flist_files,$(PROJECT_ROOT)/$(patsubst -f@%,%,$(word))),$(filter %.v %.sv,$(word))))

export VERILOG_FILES       := $(sort $(addprefix $(PROJECT_ROOT)/,$(call flist_files,$(PROJECT_ROOT)/rtl/csh_nvme.f)))
export VERILOG_INCLUDE_DIRS  = $(PROJECT_ROOT)/rtl/include
export SDC_FILE              = $(SYN_DIR)/constraint.sdc

# Synthesis reads SDC_FILE, and every later stage reads the SDC that the stage
# before it wrote. The hook removes the reset exception before clock tree
# synthesis, which keeps it out of 4_cts.sdc and every SDC after it.
export PRE_CTS_TCL           = $(SYN_DIR)/reset_release.tcl

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Exactly the shapes that the RAM wrappers instantiate
SYN_MACROS = fakeram7_256x256 \
             fakeram7_64x256 \
             fakeram_256x128 \
             fakeram_256x64 \
             fakeram_512x8 \
             fakeregfile_32x46 \
             fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macro Liberty files have one corner, so both corners share them
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Work folders
# ----------------------------------------------------------------------------
export WORK_HOME   ?= $(PROJECT_ROOT)/build/syn
export FLOW_VARIANT = base

# ----------------------------------------------------------------------------
# Floorplan and placement (unit layout)
# ----------------------------------------------------------------------------
# The macros take a large part of each unit's area, so the core is sized
# loosely and cells are spread to leave room for hold and timing repair.
# csh_dma_rd left thousands of violations in its first detailed-route
# iteration at the defaults, so it gets a looser core and lower density.
# csh_dma_wr, the other mover, has the same 256-bit lane shifter and a
# similar cell count, so it gets the same floorplan.
ifneq ($(filter $(PNR_UNIT),csh_dma_rd csh_dma_wr),)
export CORE_UTILIZATION  ?= 30
export PLACE_DENSITY     ?= 0.45
endif
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.55
export SKIP_LAST_GASP    ?= 1
