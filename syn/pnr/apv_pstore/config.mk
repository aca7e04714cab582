# apv_pstore block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_pstore
export DESIGN_NICKNAME = apv_top_apv_pstore
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 40

# Build the store with the ports that apv_top gives it, one per search port and one for the tracks
export VERILOG_TOP_PARAMS = PORTS 5 SIDE_PORT 4

# Space the macros 12 um apart, with 8 um of placement rows between them. With the shared 2 um halo
# the macro arrays had no rows inside, clock tree synthesis put the leaf buffers of the macro clocks
# inside the arrays, and legalization moved them up to 106 um away. The macro clocks then arrived up
# to 350 ps after the flops that drive their pins at the fast corner, beyond what hold repair could
# buffer.
export MACRO_PLACE_HALO = 6 6
