# SRAM macro models, with their shared package first
SRAM_MODEL_PKG := dv/sram/apv_sram_model_pkg.sv
SRAM_MODELS := $(SRAM_MODEL_PKG) $(filter-out $(SRAM_MODEL_PKG),$(sort $(wildcard dv/sram/*.sv)))
