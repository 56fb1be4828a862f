ROOT := $(abspath .)
BUILD := $(ROOT)/build
PYTHON ?= python3
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# CI runs the checks side by side, at most CI_JOBS recipes at once. The top-level cases of
# make test run once, in the coverage build, which gives their results and the coverage
# together, so CI takes only the other parts of test from CI_TEST.
CI_JOBS ?= 4
CI_TEST := unit model-test
CI_CHECKS := mutants coverage formal $(CI_TEST) lint elab

RTL_F := rtl/gw.f
CHK_F := rtl/chk/chk.f
TOP := gw_top
VLT := rtl/lint/gw.vlt

UNIT_TESTS :=
-include dv/unit/*/unit.mk
-include formal/formal.mk

.PHONY: all ci lint elab test unit model-test top-test soak accuracy perf coverage formal mutants synth pnr clean

all: ci

ci:
	$(MAKE) -k -j $(CI_JOBS) --output-sync=target $(addprefix ci-,$(CI_CHECKS))

ci-%:
	@start=$$(date +%s); status=0; $(MAKE) --no-print-directory $* || status=$$?; \
	echo "ci: $* finished with status $$status in $$(( $$(date +%s) - start )) s"; exit $$status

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

# random runs on more seeds, outside CI
SOAK_SEEDS ?= 200
soak:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --soak $(SOAK_SEEDS) 'rand_*'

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

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
