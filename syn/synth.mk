# Synthesis and timing of the full-size design

SYN_DIR := $(BUILD)/synth
SYN_PNR_DIR ?= $(abspath $(BUILD))/pnr
STA ?= sta
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

# Slow corner, RVT cells, as the platform lists them for CORNER = WC
SYN_STD_NAMES := \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib
SYN_STD_LIBS := $(addprefix $(SYN_DIR)/lib/,$(SYN_STD_NAMES))
SYN_MACRO_LIBS := $(sort $(wildcard $(SYN_LIB_DIR)/fakeram*.lib $(SYN_LIB_DIR)/fakeregfile*.lib))
SYN_LIGHT_LIBS := $(addprefix $(SYN_DIR)/lib/light/,$(notdir $(SYN_MACRO_LIBS)))

# Run OpenSTA once: $(1) report tag, $(2) macro libraries
define syn_sta
	@start=$$(date +%s); \
	SYN_DIR=$(SYN_DIR) SYN_TOP=$(TOP) SYN_STA_TAG=$(1) SYN_STD_LIBS="$(SYN_STD_LIBS)" \
	  SYN_MACRO_LIBS="$(2)" $(STA) -no_init -no_splash -exit syn/apv_sta.tcl > $(SYN_DIR)/$(1).log 2>&1 \
	  || { echo "synth: FAILED in opensta, see $(SYN_DIR)/$(1).log"; tail -20 $(SYN_DIR)/$(1).log; exit 1; }; \
	grep "^sta:" $(SYN_DIR)/$(1).log; \
	echo $$(( $$(date +%s) - start )) > $(SYN_DIR)/$(1)_seconds.txt
endef

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYN_MACRO_LIBS)" || { echo "synth: no macro libraries in $(SYN_LIB_DIR)"; exit 1; }
	@mkdir -p $(SYN_DIR)/lib/light
	@rm -f $(SYN_DIR)/*.json $(SYN_DIR)/*.txt $(SYN_DIR)/*.log $(SYN_DIR)/apv_top.v
	@echo "synth: unpack the slow-corner RVT libraries into $(SYN_DIR)/lib"
	@for name in $(SYN_STD_NAMES); do \
	  file=$(SYN_LIB_DIR)/$$name; test -f $$file || file=$$file.gz; \
	  zcat -f $$file > $(SYN_DIR)/lib/$$name || exit 1; \
	done
	@echo "synth: copy the macro libraries with input pins at one gate load"
	@for lib in $(SYN_MACRO_LIBS); do \
	  sed 's/capacitance : 0\.005;/capacitance : 0.0005;/' $$lib > $(SYN_DIR)/lib/light/$$(basename $$lib) || exit 1; \
	done
	@echo "synth: yosys, top $(TOP), full size, log $(SYN_DIR)/yosys.log"
	@start=$$(date +%s); \
	TMPDIR=/tmp SYN_DIR=$(SYN_DIR) SYN_TOP=$(TOP) SYN_FILELIST=$(FILELIST) \
	  SYN_STD_LIBS="$(SYN_STD_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	  $(YOSYS) -q -l $(SYN_DIR)/yosys.log -c syn/apv_synth.tcl \
	  || { echo "synth: FAILED in yosys, see $(SYN_DIR)/yosys.log"; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(SYN_DIR)/yosys_seconds.txt
	@echo "synth: opensta, slow corner, PDK macro libraries"
	$(call syn_sta,sta,$(SYN_MACRO_LIBS))
	@echo "synth: opensta, slow corner, macro input pins at one gate load"
	$(call syn_sta,sta_light,$(SYN_LIGHT_LIBS))
	@echo "synth: report $(SYN_DIR)/report.txt"
	@$(PYTHON) syn/apv_synth_report.py --dir $(SYN_DIR) --top $(TOP) \
	  $(if $(and $(PNR_REPORTED),$(filter apv_top,$(TOP))),--pnr $(SYN_PNR_DIR) --blocks $(PNR_REPORTED))
