SYN_DIR := $(abspath .)
ROOT := $(abspath ..)
BUILD := $(ROOT)/build/syn
FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/config.mk \
	SYN_DIR=$(SYN_DIR) SYN_BUILD=$(BUILD) WORK_HOME=$(BUILD) FLOW_VARIANT=$(VARIANT)
VARIANT ?= full
export TMPDIR ?= /tmp

.PHONY: files synth pnr

files:
	mkdir -p $(BUILD)
	cd $(ROOT)/rtl && for list in $$(sed -n 's/^-F //p' gw.f); do \
	  dir=$$(dirname $$list); \
	  sed "s#^#$(ROOT)/rtl/$$dir/#" $$list; \
	done > $(BUILD)/files.txt

synth: files
	$(FLOW) synth

pnr: files
	$(FLOW)
