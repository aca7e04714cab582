# Shared ASAP7 settings of the blocks and the top

APV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
APV_PLATFORM := $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7

# Read the whole shipped file list with the SRAM macros mapped
export VERILOG_FILES = $(addprefix $(APV_ROOT)/,$(shell grep -v -e '^\s*//' -e '^\s*$$' $(APV_ROOT)/rtl/apv.f))
export VERILOG_DEFINES = -D APV_SRAM_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(APV_ROOT)/syn/pnr/apv_keep.tcl

# Offer every macro shape of the platform, as the RAM wrappers may pick any of them
APV_MACROS := $(sort $(basename $(notdir $(wildcard $(APV_PLATFORM)/lef/fakeram*.lef $(APV_PLATFORM)/lef/fakeregfile*.lef))))
APV_MACRO_LIBS := $(foreach macro,$(APV_MACROS),$(APV_PLATFORM)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS += $(foreach macro,$(APV_MACROS),$(APV_PLATFORM)/lef/$(macro).lef)
export ADDITIONAL_LIBS += $(APV_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time at the slow and the fast corner, and synthesize for the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(APV_MACRO_LIBS) $(call apv_block_libs,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(APV_MACRO_LIBS) $(call apv_block_libs,BC)

# Give each hardened block its own timing model per corner
apv_block_libs = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block)_$(1).lib)

# Leave full adders to ABC instead of the platform's adder cells
export ADDER_MAP_FILE =
