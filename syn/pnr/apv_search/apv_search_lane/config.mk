# apv_search_lane block, hardened inside apv_search

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_search_lane
export DESIGN_NICKNAME = apv_top_apv_search_apv_search_lane
include $(APV_BLOCK_DIR)/../../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 45

# Map for area, because eight contexts mapped to 51,909 cells with the speed script, over the
# block limit of 50,000, and to 47,894 with this one
export ABC_AREA = 1
