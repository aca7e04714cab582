# apv_pstore block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_pstore
export DESIGN_NICKNAME = apv_top_apv_pstore
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

# Build the store with the ports that apv_top gives it, one per search port and one for the tracks
export VERILOG_TOP_PARAMS = PORTS 5 SIDE_PORT 4

# Size the die to the 40 macros (73,854 um2), their channels and 4,259 um2 of logic. A utilization
# of 40% over macros and cells together gave a die whose rows held 38,172 tap and end cap cells,
# and detailed route reached 22 GB in its first iteration.
export DIE_AREA = 0 0 313.84 382.56
export CORE_AREA = 1.08 1.08 312.76 381.48

# Place the macros by hand in facing pairs of columns, two tiers high, with a 10 um channel of rows
# between the pins of a pair for its pin flops and clock buffers, a 24 um band of rows between the
# tiers for the port logic, and 10 um bands at the bottom and top for the port buffers
export MACRO_PLACEMENT_TCL = $(APV_BLOCK_DIR)/macro_place.tcl

# Keep the pins off the left and right edges, where the macro columns leave no rows for port buffers
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*

# Build one clock tree over the macros and the flops. With separate trees the macro clocks arrived
# up to 350 ps after those of their pin flops at the fast corner, and hold repair took 6,631 buffers.
# In one tree a macro shares its leaf buffer, or its level, with the flops around its clock pin.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
