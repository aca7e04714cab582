# apv_tracks block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_tracks
export DESIGN_NICKNAME = apv_top_apv_tracks
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

# Size the die at 60% over macros and cells. At 45% the die was 277 um square, and its detailed route
# took more than 24 GB in its second iteration, since the router's memory grows with the die area.
export CORE_UTILIZATION = 60

# Keep the macros 12 um inside the die edge. The macro placer put three table macros against the left
# edge, behind output pins, and detailed placement found no site within reach for 26 of their port
# buffers (DPL-0036).
export RTLMP_FENCE_LX = 12
export RTLMP_FENCE_LY = 12
export RTLMP_FENCE_UX = 226
export RTLMP_FENCE_UY = 226

# Repair hold at clock tree synthesis and after global route to 10 ps above zero. The layout of
# 44cb774 had -1.8 ps of hold after global route at the address pins of a track table macro.
export HOLD_SLACK_MARGIN = 10
