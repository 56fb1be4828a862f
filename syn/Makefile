SYN_DIR := $(abspath .)
ROOT := $(abspath ..)
BUILD := $(ROOT)/build/syn
VARIANT ?= full
FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/config.mk \
	SYN_DIR=$(SYN_DIR) SYN_BUILD=$(BUILD) WORK_HOME=$(BUILD) FLOW_VARIANT=$(VARIANT)
export TMPDIR ?= /tmp

.PHONY: files synth synth-timing pnr pnr-report

files:
	mkdir -p $(BUILD)
	cd $(ROOT)/rtl && for list in $$(sed -n 's/^-F //p' gw.f); do \
	  dir=$$(dirname $$list); \
	  sed "s#^#$(ROOT)/rtl/$$dir/#" $$list; \
	done > $(BUILD)/files.txt

synth: files
	$(FLOW) synth
	$(MAKE) synth-timing

# slow-corner timing of the synthesized netlist before placement
flow_var = $$($(FLOW) --no-print-directory print-$(1) | sed -n 's/^$(1): //p')

synth-timing:
	results=$(call flow_var,RESULTS_DIR); \
	reports=$(call flow_var,REPORTS_DIR); \
	libs="$(call flow_var,WC_LIB_FILES)"; \
	if [ -z "$$libs" ] || [ ! -s "$$results/1_2_yosys.v" ]; then \
	  echo "synth-timing: no netlist or libraries for $$results" >&2; exit 1; \
	fi; \
	mkdir -p "$$reports" && rm -f "$$reports/synth_timing.rpt" && \
	TIMING_LIBS="$$libs" TIMING_NETLIST="$$results/1_2_yosys.v" \
	TIMING_SDC=$(SYN_DIR)/constraints.sdc TIMING_REPORT="$$reports/synth_timing.rpt" \
	sta -no_init -exit $(SYN_DIR)/timing.tcl > "$$reports/synth_timing.log" && \
	python3 $(SYN_DIR)/timing_summary.py "$$reports/synth_timing.rpt"

# layout runs the reduced configuration, see the README
PNR_VARIANT := reduced
PNR_FLOW = $(FLOW) FLOW_VARIANT=$(PNR_VARIANT)

pnr: files
	$(PNR_FLOW)
	$(MAKE) pnr-report

pnr-report:
	$(PNR_FLOW) print-RESULTS_DIR print-REPORTS_DIR print-LOG_DIR print-WC_LIB_FILES \
	  print-BC_LIB_FILES > $(BUILD)/pnr_$(PNR_VARIANT)_vars.txt
	python3 $(SYN_DIR)/pnr_report.py $(BUILD)/pnr_$(PNR_VARIANT)_vars.txt
