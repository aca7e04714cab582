# apv_detect_thresh block, hardened inside apv_detect

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_detect_thresh
export DESIGN_NICKNAME = apv_top_apv_detect_apv_detect_thresh
include $(APV_BLOCK_DIR)/../../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

# Make room at the edges for 5,377 port bits, nearly all of them the two window lines. At 35% the die
# edge had 3,876 pin positions, 2 tracks apart.
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
