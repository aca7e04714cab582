# apv_search block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_search
export DESIGN_NICKNAME = apv_top_apv_search
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 45

# Harden the lane on its own, since the unit holds two lanes of about 47,000 cells each
export BLOCKS = apv_search_lane
