# Random scene soak, outside CI

SOAK_SEED ?= soak
SOAK_SEEDS ?= 20
SOAK_MALFORMED ?= 0
SOAK_FLAGS := $(if $(filter 1,$(SOAK_MALFORMED)),--malformed)

.PHONY: soak soak-macros
soak: sim
	@echo "soak: $(SOAK_SEEDS) random scenes from seed $(SOAK_SEED)"
	$(PYTHON) dv/soak/soak.py --seed $(SOAK_SEED) --runs $(SOAK_SEEDS) --build $(BUILD) --jobs $(JOBS) $(SOAK_FLAGS)

soak-macros: sim-macros
	@echo "soak-macros: $(SOAK_SEEDS) random scenes from seed $(SOAK_SEED) on the SRAM macro models"
	$(PYTHON) dv/soak/soak.py --seed $(SOAK_SEED) --runs $(SOAK_SEEDS) --build $(MACRO_BUILD) --jobs $(JOBS) $(SOAK_FLAGS)
