# apv_pstore block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_pstore
export DESIGN_NICKNAME = apv_top_apv_pstore
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 40

# Build the store with the ports that apv_top gives it, one per search port and one for the tracks
export VERILOG_TOP_PARAMS = PORTS 5 SIDE_PORT 4
