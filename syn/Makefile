SYN_DIR := $(abspath .)
ROOT := $(abspath ..)
BUILD := $(ROOT)/build/syn
FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/config.mk \
	SYN_DIR=$(SYN_DIR) SYN_BUILD=$(BUILD) WORK_HOME=$(BUILD) FLOW_VARIANT=$(VARIANT)
VARIANT ?= full
export TMPDIR ?= /tmp

.PHONY: files synth pnr pnr-report

files:
	mkdir -p $(BUILD)
	cd $(ROOT)/rtl && for list in $$(sed -n 's/^-F //p' gw.f); do \
	  dir=$$(dirname $$list); \
	  sed "s#^#$(ROOT)/rtl/$$dir/#" $$list; \
	done > $(BUILD)/files.txt

synth: files
	$(FLOW) synth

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
