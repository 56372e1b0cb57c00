# =============================================================================
# config.mk
# OpenROAD flow settings for ASAP7
# =============================================================================

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Expand a file list, nested lists in place, include directories dropped
read_list = $(if $(1),$(foreach item,$(shell sed -e 's://.*::' -e 's:^-f *:@:' $(ROOT)/$(1)),$(if $(filter @%,$(item)),$(call read_list,$(item:@%=%)),$(filter-out +%,$(item)))))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM             = asap7
export DESIGN_NAME         ?= kun_dcls_top
export DESIGN_NICKNAME     ?= $(DESIGN_NAME)

export VERILOG_FILES        = $(addprefix $(ROOT)/,$(call read_list,rtl/kun_dcls.f))
export VERILOG_INCLUDE_DIRS = $(ROOT)/rtl/lib
# KUN_SRAM_MACRO tiles the undo banks from fakeram macros, and KUN_ASAP7
# takes the library clock-gate cell in place of the behavioral latch gate.
export VERILOG_DEFINES      = -D KUN_SRAM_MACRO -D KUN_ASAP7
export SDC_FILE             = $(ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
# SIZES overrides parameters of the module built, as NAME=VALUE pairs
export SYNTH_SLANG_ARGS     = --unroll-limit=1000000 $(addprefix -G ,$(SIZES))

# -----------------------------------------------------------------------------
# Undo-bank macros and corners
# -----------------------------------------------------------------------------

RAM_MACROS                  = fakeram7_128x64 fakeram7_256x32

export ADDITIONAL_LEFS      = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The fakeram macros have no GDS, and adders are left to ABC instead of the
# platform adder map.
export GDS_ALLOW_EMPTY      = fake.*
export ADDER_MAP_FILE      :=

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------

export CORE_UTILIZATION    ?= 40
export PLACE_DENSITY       ?= 0.60
export MACRO_PLACE_HALO     = 2 2
