# apv_top with every unit as a hardened block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_top
export DESIGN_NICKNAME = apv_top
include $(APV_BLOCK_DIR)/asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export BLOCKS = apv_regs apv_ingest apv_detect apv_fit apv_pstore apv_search apv_assign apv_tracks
export CORE_UTILIZATION = 60

# Leave room between core and die for the power ring that the platform's grid for designs with
# hardened blocks puts around the core (M5 and M6, 2.2 um wide with its offset). The flow's default
# margin of 1 um is too narrow for it (PDN-0351).
export CORE_MARGIN = 3
