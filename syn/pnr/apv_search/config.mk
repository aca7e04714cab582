# apv_search block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_search
export DESIGN_NICKNAME = apv_top_apv_search
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 45

# Harden the lane on its own, since the unit holds two lanes of about 47,000 cells each
export BLOCKS = apv_search_lane

# Leave room between core and die for the power ring that the platform's grid for designs with
# hardened blocks puts around the core (M5 and M6, 2.2 um wide with its offset). The flow's default
# margin of 1 um is too narrow for it (PDN-0351).
export CORE_MARGIN = 3
