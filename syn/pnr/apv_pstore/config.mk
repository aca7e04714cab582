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

# Keep the flow's clock tree, with the macro clocks on a tree of their own balanced against that of the
# flops. In these columns it needed 499 hold buffers after clock tree synthesis. One tree over macros and
# flops together (-no_insertion_delay) needed 1,039, because it hung the macro clock pins on branch
# buffers of the tree over long wires, and fixed sink clusters of 10 within 20 um needed 2,124.

# Repair hold at clock tree synthesis and after global route to 10 ps above zero. The layout of
# 2e2470d entered detailed route with -7.8 ps of hold, left after the incremental route of the
# buffers that its global route repair had inserted.
export HOLD_SLACK_MARGIN = 10
