# apv_fit block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_fit
export DESIGN_NICKNAME = apv_top_apv_fit
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 40

# Repair hold at clock tree synthesis and after global route to 10 ps above zero:
# the first layout ended at -0.7 ps of hold at the fast corner after detailed route
export HOLD_SLACK_MARGIN = 10
