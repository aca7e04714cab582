# apv_ingest block

APV_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = apv_ingest
export DESIGN_NICKNAME = apv_top_apv_ingest
include $(APV_BLOCK_DIR)/../asap7.mk
export SDC_FILE = $(APV_BLOCK_DIR)/constraint.sdc

export CORE_UTILIZATION = 40

# Repair hold at clock tree synthesis and after global route to 10 ps above zero. The layout of
# e307865 ended at -6.3 ps of hold at the fast corner after detailed route, at the write-data pins of
# a line buffer macro whose clock arrived 27 ps after that of its pin flops.
export HOLD_SLACK_MARGIN = 10
