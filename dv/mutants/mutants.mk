# Mutant runs

# Units whose own tests pass, so their rows run in CI
MUTANT_UNITS ?= ingest detect fit pstore search assign tracks regs common
MUTANT_IDS ?=

.PHONY: mutants

mutants:
	@echo "mutants: rows of $(MUTANT_UNITS) from dv/mutants/mutants.tsv"
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(JOBS) --units "$(MUTANT_UNITS)" $(MUTANT_IDS)
