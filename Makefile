ROOT := $(abspath .)
BUILD := $(ROOT)/build
PYTHON ?= python3
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# CI runs the checks side by side, at most CI_JOBS recipes at once. The top-level cases of
# make test and of the nonlinear unit's nlu-test run once, in the coverage builds, which give
# their results and the coverage together, so CI takes only the other parts of test from CI_TEST.
CI_JOBS ?= 4
CI_TEST := unit model-test reduced-test nlu-model-test nlu-bound
CI_CHECKS := mutants nlu-mutants coverage nlu-coverage formal $(CI_TEST) lint elab

RTL_F := rtl/gw.f
CHK_F := rtl/chk/chk.f
TOP := gw_top
VLT := rtl/lint/gw.vlt
NLU_F := rtl/nlu/nlu.f
NLU_CHK_F := rtl/nlu/chk/chk.f
NLU_TOP := gw_nlu_top

UNIT_TESTS :=
-include dv/unit/*/unit.mk
-include dv/nlu/unit/*/unit.mk
-include dv/nlu/*.mk
-include formal/formal.mk

.PHONY: all ci lint elab test unit model-test top-test reduced-test soak accuracy perf coverage formal mutants nlu-mutants \
	synth synth-timing synth-nlu pnr pnr-nlu pnr-unit synth-reduced gate gate-test gate-test-x gate-reset clean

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
	verilator --lint-only -Wall $(VLT) -F $(NLU_F) --top-module $(NLU_TOP)
	verilator --lint-only -Wall $(VLT) -F $(NLU_F) -F $(NLU_CHK_F) --top-module $(NLU_TOP)
	slang --quiet -F $(NLU_F) --top $(NLU_TOP)
	slang --quiet -F $(NLU_F) -F $(NLU_CHK_F) --top $(NLU_TOP)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	yosys -q -l $(BUILD)/elab/nlu_elab.log -c syn/elab_nlu.tcl

test: unit model-test top-test reduced-test nlu-model-test nlu-bound nlu-test

unit: $(UNIT_TESTS)

model-test:
	$(PYTHON) -m pytest -q dv/model
	$(PYTHON) dv/model/accuracy.py

top-test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS)

# four-lane cases on the configuration that make pnr lays out
REDUCED_DEFINES := GW_LANES=4 GW_ACT_WORDS=2048 GW_WGT_WORDS=256 GW_OBUF_WORDS=256
REDUCED_ARGS := --cases dv/tests/cases/reduced $(addprefix --define ,$(REDUCED_DEFINES))

reduced-test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) $(REDUCED_ARGS) 'reduced_*'

# random runs on more seeds, outside CI, at full size or with SOAK_CONFIG=reduced
SOAK_SEEDS ?= 200
SOAK_BASE ?= 1000
SOAK_CONFIG ?= full
SOAK_ARGS := --soak $(SOAK_SEEDS) --soak-base $(SOAK_BASE) $(if $(filter reduced,$(SOAK_CONFIG)),$(REDUCED_ARGS))
soak:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) $(SOAK_ARGS) 'rand_*'

accuracy:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --accuracy 'accuracy/*'
	$(PYTHON) dv/model/accuracy.py

perf:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --perf

coverage:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --coverage --accuracy

mutants:
	$(PYTHON) dv/mutants/mutants.py run --jobs $(JOBS)

nlu-mutants:
	$(PYTHON) dv/mutants/mutants.py --block nlu run --jobs $(JOBS)

synth:
	$(MAKE) -C syn synth

synth-timing:
	$(MAKE) -C syn synth-timing

# the nonlinear unit on its own
synth-nlu:
	$(MAKE) -C syn synth-nlu VARIANT=nlu

pnr:
	$(MAKE) -C syn pnr

# the nonlinear unit's layout units alone
pnr-nlu:
	$(MAKE) -C syn pnr-nlu

# one layout unit of syn/units.mk
pnr-unit:
	$(MAKE) -C syn pnr-unit UNIT=$(UNIT)

# gate level on the reduced configuration's synthesized netlist, in Icarus with the platform's
# cell models. Builds and runs are capped at GATE_MEM_KB of virtual memory because the machine
# is shared with synthesis and layout jobs.
GATE := $(BUILD)/gate
GATE_SYN := $(BUILD)/syn/results/asap7/grasswren/reduced
GATE_NETLIST := $(GATE_SYN)/1_2_yosys.v
GATE_MEM_KB ?= 12000000
GATE_CASE := reduced_gate_conv3x3
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
FAKERAM := dv/gate/gw_gate_fakeram.v

# more iverilog arguments, for example a second root module (-s) that dumps a few scopes
GATE_EXTRA ?=

# gate-test starts every flop at zero, gate-test-x runs the same layer from X with the
# platform's cell models
ZERO_START_MODELS := dv/gate/gw_gate_dff_zero.v dv/gate/DFFHQx4_ASAP7_75t_R.v \
	$(filter-out %_SEQ_RVT_TT_220101.v,$(CELL_MODELS))

gate: gate-test gate-reset

synth-reduced:
	$(MAKE) -C syn synth VARIANT=reduced

$(GATE_NETLIST):
	$(MAKE) synth-reduced

$(GATE)/case/case.hex: dv/tests/cases/reduced/$(GATE_CASE).json dv/gate/gate_case.py $(wildcard dv/model/*.py)
	mkdir -p $(GATE)/case
	$(PYTHON) dv/model/gen.py dv/tests/cases/reduced/$(GATE_CASE).json $(GATE)/case
	$(PYTHON) dv/gate/gate_case.py $(GATE)/case/stim.txt $(GATE)/case

# one four-lane layer from APB push to the written output, checked against the model
gate-test: $(GATE_NETLIST) $(GATE)/case/case.hex
	ulimit -v $(GATE_MEM_KB) && iverilog -g2012 -I dv/gate -o $(GATE)/case_zero.vvp -s tb_gate_case \
	  dv/gate/tb_gate_case.v $(FAKERAM) $< $(ZERO_START_MODELS) $(GATE_EXTRA)
	ulimit -v $(GATE_MEM_KB) && vvp -n $(GATE)/case_zero.vvp +case=$(GATE)/case | tee $(GATE)/case_zero.log
	grep -q '^TEST PASSED' $(GATE)/case_zero.log

gate-test-x: $(GATE_NETLIST) $(GATE)/case/case.hex
	ulimit -v $(GATE_MEM_KB) && iverilog -g2012 -I dv/gate -o $(GATE)/case_x.vvp -s tb_gate_case \
	  dv/gate/tb_gate_case.v $(FAKERAM) $< $(CELL_MODELS) $(GATE_EXTRA)
	ulimit -v $(GATE_MEM_KB) && vvp -n $(GATE)/case_x.vvp +case=$(GATE)/case | tee $(GATE)/case_x.log
	grep -q '^TEST PASSED' $(GATE)/case_x.log

# every flop and macro starting unknown
gate-reset: $(GATE_NETLIST)
	mkdir -p $(GATE)
	ulimit -v $(GATE_MEM_KB) && iverilog -g2012 -I dv/gate -o $(GATE)/reset_x.vvp -s tb_reset_x \
	  dv/gate/tb_reset_x.v $(FAKERAM) $< $(CELL_MODELS) $(GATE_EXTRA)
	ulimit -v $(GATE_MEM_KB) && vvp -n $(GATE)/reset_x.vvp | tee $(GATE)/reset_x.log
	grep -q '^TEST PASSED' $(GATE)/reset_x.log

clean:
	rm -rf $(BUILD)
