ROOT := $(abspath .)
BUILD := $(ROOT)/build
PYTHON ?= python3
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_F := rtl/gw.f
CHK_F := rtl/chk/chk.f
TOP := gw_top
VLT := rtl/lint/gw.vlt

UNIT_TESTS :=
-include dv/unit/*/unit.mk
-include formal/formal.mk

.PHONY: all ci lint elab test unit model-test top-test accuracy perf coverage formal mutants synth synth-timing pnr clean

all: ci

ci: lint test elab coverage formal mutants

# lint of the shipped build and of the simulation build with checkers
lint:
	verilator --lint-only -Wall $(VLT) -F $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall $(VLT) -F $(RTL_F) -F $(CHK_F) --top-module $(TOP)
	slang --quiet -F $(RTL_F) --top $(TOP)
	slang --quiet -F $(RTL_F) -F $(CHK_F) --top $(TOP)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

test: unit model-test top-test

unit: $(UNIT_TESTS)

model-test:
	$(PYTHON) -m pytest -q dv/model
	$(PYTHON) dv/model/accuracy.py

top-test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS)

accuracy:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --accuracy 'accuracy/*'
	$(PYTHON) dv/model/accuracy.py

perf:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --perf

coverage:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --coverage --accuracy

mutants:
	$(PYTHON) dv/mutants/mutants.py run --jobs $(JOBS)

synth:
	$(MAKE) -C syn synth

synth-timing:
	$(MAKE) -C syn synth-timing

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
