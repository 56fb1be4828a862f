SYN_DIR := $(abspath .)
ROOT := $(abspath ..)
BUILD := $(ROOT)/build/syn
VARIANT ?= full
FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/config.mk \
	SYN_DIR=$(SYN_DIR) SYN_BUILD=$(BUILD) WORK_HOME=$(BUILD) FLOW_VARIANT=$(VARIANT)
export TMPDIR ?= /tmp

.PHONY: files files-nlu synth-nlu synth synth-timing pnr pnr-nlu pnr-unit pnr-check-unit pnr-files pnr-layout \
	pnr-report

files:
	mkdir -p $(BUILD)
	cd $(ROOT)/rtl && for list in $$(sed -n 's/^-F //p' gw.f); do \
	  dir=$$(dirname $$list); \
	  sed "s#^#$(ROOT)/rtl/$$dir/#" $$list; \
	done > $(BUILD)/files.txt

synth: files
	$(FLOW) synth
	$(MAKE) synth-timing

# the nonlinear unit's file list, with the nested lists expanded in order
files-nlu:
	mkdir -p $(BUILD)
	python3 $(SYN_DIR)/file_list.py $(ROOT)/rtl/nlu/nlu.f > $(BUILD)/files_nlu.txt

synth-nlu: files-nlu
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
	TIMING_TOP=$(call flow_var,DESIGN_NAME) TIMING_LIBS="$$libs" TIMING_NETLIST="$$results/1_2_yosys.v" \
	TIMING_SDC=$(SYN_DIR)/constraints.sdc TIMING_REPORT="$$reports/synth_timing.rpt" \
	sta -no_init -exit $(SYN_DIR)/timing.tcl > "$$reports/synth_timing.log" && \
	python3 $(SYN_DIR)/timing_summary.py "$$reports/synth_timing.rpt"

# Layout runs the reduced configuration unit by unit, see the README. Every unit
# is laid out before any is reported, so one failing unit does not hide the rest.
include $(SYN_DIR)/units.mk
UNIT_FLOW = $(FLOW) FLOW_VARIANT=$(UNIT)
# A wrapper of a library module names the module and the folder of its package in
# units.mk (<unit>_MODULE, <unit>_DIR).
UNIT_MODULE = $(or $($(UNIT)_MODULE),$(patsubst %_flat,%,$(UNIT)))
UNIT_WRAPPER = $(wildcard $(SYN_DIR)/wrap/$(UNIT).sv)

# A unit of the nonlinear unit is found under rtl/nlu and also reads the block's own
# package and interfaces.
NLU_UNIT = $(filter $(UNIT),$(NLU_PNR_UNITS))
UNIT_ROOT = $(if $(NLU_UNIT),$(ROOT)/rtl/nlu,$(ROOT)/rtl)
UNIT_SOURCE = $(wildcard $(UNIT_ROOT)/*/$(UNIT_MODULE).sv)
UNIT_DIR = $(or $($(UNIT)_DIR),$(notdir $(patsubst %/,%,$(dir $(UNIT_SOURCE)))))
ENGINE_LISTS = pkg/pkg.f if/if.f lib/lib.f
UNIT_LISTS = $(if $(NLU_UNIT),$(ENGINE_LISTS) $(nlu_$(UNIT_DIR)_LISTS) nlu/pkg/pkg.f nlu/if/if.f \
	nlu/$(UNIT_DIR)/$(UNIT_DIR).f,$(ENGINE_LISTS) $(UNIT_DIR)/$(UNIT_DIR).f)

pnr:
	status=0; \
	$(MAKE) -k $(addprefix pnr-layout-,$(PNR_UNITS) $(NLU_PNR_UNITS)) || status=1; \
	for unit in $(PNR_UNITS) $(NLU_PNR_UNITS); do $(MAKE) pnr-report UNIT=$$unit || status=1; done; \
	exit $$status

pnr-nlu:
	status=0; \
	$(MAKE) -k $(addprefix pnr-layout-,$(NLU_PNR_UNITS)) || status=1; \
	for unit in $(NLU_PNR_UNITS); do $(MAKE) pnr-report UNIT=$$unit || status=1; done; \
	exit $$status

# make -j 2 pnr lays out two units at a time
pnr-layout-%:
	$(MAKE) pnr-layout UNIT=$*

pnr-unit:
	status=0; \
	$(MAKE) pnr-layout || status=1; \
	$(MAKE) pnr-report || status=1; \
	exit $$status

pnr-check-unit:
	@if [ -z "$(filter $(UNIT),$(PNR_UNITS) $(NLU_PNR_UNITS))" ] || [ -z "$(UNIT_SOURCE)" ]; then \
	  echo "pnr: '$(UNIT)' is not a layout unit of units.mk" >&2; exit 1; \
	fi

# the unit's own folder with the packages, interfaces and library, and its wrapper
pnr-files: pnr-check-unit
	mkdir -p $(BUILD)
	cd $(ROOT)/rtl && for list in $(UNIT_LISTS); do \
	  sed "s#^#$(ROOT)/rtl/$$(dirname $$list)/#" $$list; \
	done > $(BUILD)/files_$(UNIT).txt
	$(if $(UNIT_WRAPPER),echo $(UNIT_WRAPPER) >> $(BUILD)/files_$(UNIT).txt)

pnr-layout: pnr-files
	$(UNIT_FLOW)

pnr-report: pnr-check-unit
	$(UNIT_FLOW) print-RESULTS_DIR print-REPORTS_DIR print-LOG_DIR print-WC_LIB_FILES \
	  print-BC_LIB_FILES > $(BUILD)/pnr_$(UNIT)_vars.txt
	python3 $(SYN_DIR)/pnr_report.py --unit $(UNIT) $(BUILD)/pnr_$(UNIT)_vars.txt
