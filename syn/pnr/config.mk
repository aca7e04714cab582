# apv_top with every unit as a hardened block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_top
export DESIGN_NICKNAME = apv_top
include $(APV_BLOCK_DIR)/asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export BLOCKS = apv_regs apv_ingest apv_detect apv_fit apv_pstore apv_search apv_assign apv_tracks
export CORE_UTILIZATION = 60
