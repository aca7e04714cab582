# Shared ASAP7 settings of the blocks and the top

APV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
APV_PLATFORM := $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7

# Read the whole shipped file list with the SRAM macros mapped, but for the module of each hardened
# block (BLOCKS), which is read from the block's own timing model instead
APV_FILES = $(addprefix $(APV_ROOT)/,$(shell grep -v -e '^\s*//' -e '^\s*$$' $(APV_ROOT)/rtl/apv.f))
export VERILOG_FILES = $(filter-out $(foreach block,$(BLOCKS),%/$(block).sv),$(APV_FILES))
export VERILOG_DEFINES = -D APV_SRAM_MACROS
export SYNTH_HDL_FRONTEND = slang
# The slang front end of the flow turns every parameter, local parameter and generate variable of a
# black-boxed module into a parameter of its instance, which Yosys then rejects because the block's
# timing model declares none. Without its source the instance binds to the timing model alone, and
# the parameters that the parent passes to it are dropped (-Wno-undefined-param-override). Each
# block is laid out at the parameters that its parent gives it (VERILOG_TOP_PARAMS where they differ
# from its defaults), and make lint checks every parameter assignment against the sources.
export SYNTH_SLANG_ARGS = -Wno-undefined-param-override
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(APV_ROOT)/syn/pnr/apv_keep.tcl

# Offer every macro shape of the platform, as the RAM wrappers may pick any of them
APV_MACROS := $(sort $(basename $(notdir $(wildcard $(APV_PLATFORM)/lef/fakeram*.lef $(APV_PLATFORM)/lef/fakeregfile*.lef))))
APV_MACRO_LIBS := $(foreach macro,$(APV_MACROS),$(APV_PLATFORM)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS += $(foreach macro,$(APV_MACROS),$(APV_PLATFORM)/lef/$(macro).lef)
export ADDITIONAL_LIBS += $(APV_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# One power grid script for every level, with a layer more for each level of hardened blocks
export PDN_TCL = $(APV_ROOT)/syn/pnr/apv_pdn.tcl

# Time at the slow and the fast corner, and synthesize for the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(APV_MACRO_LIBS) $(call apv_block_libs,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(APV_MACRO_LIBS) $(call apv_block_libs,BC)

# Give each hardened block its own timing model per corner
apv_block_libs = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block)_$(1).lib)

# Leave full adders to ABC instead of the platform's adder cells
export ADDER_MAP_FILE =
