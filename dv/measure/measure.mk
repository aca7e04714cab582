# Target measurements on full-size scenes

MEASURE_DIR := dv/measure
MEASURE_RUN := $(PYTHON) $(MEASURE_DIR)

.PHONY: measure measure-fit-precision measure-fit-accuracy measure-fit-scipy measure-link measure-link-20 \
	measure-linktime measure-linktime-sweep measure-scipy-install measure-false-peaks

SWEEP_SEEDS ?= 30

# Install SciPy only when it is missing, past Debian's guard on the system Python if need be
measure-scipy-install:
	@$(PYTHON) -c "import scipy" 2>/dev/null || { \
	  echo "measure: pip install scipy"; \
	  $(PYTHON) -m pip install -q scipy || $(PYTHON) -m pip install -q --break-system-packages scipy; }

measure-fit-precision: sim
	$(MEASURE_RUN)/measure_fit.py precision --build $(BUILD)

measure-fit-accuracy: sim
	$(MEASURE_RUN)/measure_fit.py accuracy --build $(BUILD)

measure-fit-scipy: sim measure-scipy-install
	$(MEASURE_RUN)/measure_fit.py scipy --build $(BUILD)

measure-link: sim
	$(MEASURE_RUN)/measure_link.py link_correct_vortex_10 --build $(BUILD)

measure-link-20: sim
	$(MEASURE_RUN)/measure_link.py link_correct_vortex_20 --information --build $(BUILD)

measure-linktime: sim
	$(MEASURE_RUN)/measure_linktime.py --build $(BUILD)

# Run linking 0 on SWEEP_SEEDS scene seeds of each condition, outside make measure for its length
measure-linktime-sweep: sim
	$(MEASURE_RUN)/measure_linktime_sweep.py --seeds $(SWEEP_SEEDS) --build $(BUILD)

# Report false peaks, with no target to meet
measure-false-peaks:
	$(MEASURE_RUN)/false_peaks.py --build $(BUILD)

# Run every measurement and keep going past a miss
measure:
	@status=0; \
	for target in measure-fit-precision measure-fit-accuracy measure-fit-scipy measure-link measure-link-20 \
	  measure-linktime; do \
	  $(MAKE) --no-print-directory $$target || status=1; \
	done; \
	exit $$status
