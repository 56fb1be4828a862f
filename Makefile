ROOT := $(abspath .)
BUILD := $(ROOT)/build
PYTHON ?= python3
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# CI runs the checks side by side, at most CI_JOBS recipes at once. The top-level cases of
# make test run once, in the coverage build, which gives their results and the coverage
# together, so CI takes only the other parts of test from CI_TEST.
CI_JOBS ?= 4
CI_TEST := unit model-test reduced-test
CI_CHECKS := mutants coverage formal $(CI_TEST) lint elab

RTL_F := rtl/gw.f
CHK_F := rtl/chk/chk.f
TOP := gw_top
VLT := rtl/lint/gw.vlt

UNIT_TESTS :=
-include dv/unit/*/unit.mk
-include formal/formal.mk

.PHONY: all ci lint elab test unit model-test top-test reduced-test soak accuracy perf coverage formal mutants \
	synth synth-timing pnr pnr-unit synth-reduced gate gate-netlist gate-test gate-reset clean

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

test: unit model-test top-test reduced-test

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

synth-timing:
	$(MAKE) -C syn synth-timing

pnr:
	$(MAKE) -C syn pnr

# one layout unit of syn/units.mk
pnr-unit:
	$(MAKE) -C syn pnr-unit UNIT=$(UNIT)

# gate level on the reduced configuration's synthesized netlist
GATE := $(BUILD)/gate
GATE_SYN := $(BUILD)/syn/results/asap7/grasswren/reduced
CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
FAKERAM := dv/gate/fakeram7_256x256.v dv/gate/fakeram7_64x256.v

gate: gate-test gate-reset

synth-reduced:
	$(MAKE) -C syn synth VARIANT=reduced

$(GATE_SYN)/1_2_yosys.v:
	$(MAKE) synth-reduced

$(GATE)/gw_top_gate.v: $(GATE_SYN)/1_2_yosys.v dv/gate/gate_netlist.tcl
	mkdir -p $(GATE)
	$(MAKE) -s -C syn files
	$(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk SYN_DIR=$(ROOT)/syn \
	  SYN_BUILD=$(BUILD)/syn WORK_HOME=$(BUILD)/syn FLOW_VARIANT=reduced print-WC_LIB_FILES \
	  | sed -n 's/^WC_LIB_FILES: //p' > $(GATE)/libs.txt
	test -s $(GATE)/libs.txt
	GATE_LIBS="$$(cat $(GATE)/libs.txt)" GATE_DIR=$(ROOT)/dv/gate GATE_NETLIST=$< GATE_OUT=$@ \
	  yosys -q -l $(GATE)/netlist.log -c dv/gate/gate_netlist.tcl

gate-netlist: $(GATE)/gw_top_gate.v

# the class-based testbench on the netlist, one four-lane case; the define only gives the
# build its own folder
gate-test: $(GATE)/gw_top_gate.v
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --cases dv/tests/cases/reduced --define GW_GATE_NETLIST \
	  --design $(GATE)/gw_top_gate.v $(addprefix --design ,$(FAKERAM)) reduced_conv3x3_c4

# every flop and macro starting unknown, with the platform's cell models
gate-reset: $(GATE_SYN)/1_2_yosys.v
	mkdir -p $(GATE)
	iverilog -g2012 -o $(GATE)/reset_x.vvp -s tb_reset_x dv/gate/tb_reset_x.v $(FAKERAM) \
	  $< $(wildcard $(CELL_MODELS)/asap7sc7p5t_*.v)
	vvp -n $(GATE)/reset_x.vvp | tee $(GATE)/reset_x.log
	grep -q '^TEST PASSED' $(GATE)/reset_x.log

clean:
	rm -rf $(BUILD)
