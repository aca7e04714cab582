# apv_detect block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_detect
export DESIGN_NICKNAME = apv_top_apv_detect
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 45
