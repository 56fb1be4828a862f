# The nonlinear unit's synthesized netlist in Icarus, with the macro models of dv/gate and the
# platform's cell models. The default netlist is the one make synth-nlu writes into this clone.
NLU_GATE := $(BUILD)/nlu_gate
NLU_GATE_NETLIST ?= $(BUILD)/syn/results/asap7/grasswren_nlu/nlu/1_2_yosys.v
NLU_GATE_CASE := dv/nlu/tests/cases/gate/nlu_gate_mix.json
NLU_GATE_MACROS = $(FAKERAM) dv/gate/gw_gate_regfile.v
NLU_GATE_TB := dv/nlu/gate
NLU_IVERILOG := iverilog -g2012 -I dv/gate

.PHONY: nlu-gate nlu-gate-test nlu-gate-test-x nlu-gate-reset nlu-gate-netlist gate-models

nlu-gate: gate-models nlu-gate-test nlu-gate-reset

# the macro models alone, on unwritten words and unknown enables and addresses
gate-models:
	mkdir -p $(NLU_GATE)
	iverilog -g2012 -o $(NLU_GATE)/macros.vvp -s tb_gate_macros dv/gate/tb_gate_macros.v \
	  $(NLU_GATE_MACROS)
	vvp -n $(NLU_GATE)/macros.vvp | tee $(NLU_GATE)/macros.log
	grep -q '^TEST PASSED' $(NLU_GATE)/macros.log

# A missing netlist fails here rather than starting an hour of synthesis from a test target.
nlu-gate-netlist:
	@test -s $(NLU_GATE_NETLIST) || { echo "no netlist at $(NLU_GATE_NETLIST), run make synth-nlu or set NLU_GATE_NETLIST" >&2; exit 1; }

$(NLU_GATE)/case/case.hex: $(NLU_GATE_CASE) dv/gate/gate_case.py $(wildcard dv/nlu/model/*.py)
	mkdir -p $(NLU_GATE)/case
	$(PYTHON) dv/nlu/model/gen.py $(NLU_GATE_CASE) $(NLU_GATE)/case
	$(PYTHON) dv/gate/gate_case.py $(NLU_GATE)/case/stim.txt $(NLU_GATE)/case

# every function pushed over APB, checked against the model, with every flop starting at zero
nlu-gate-test: nlu-gate-netlist $(NLU_GATE)/case/case.hex
	ulimit -v $(GATE_MEM_KB) && $(NLU_IVERILOG) -o $(NLU_GATE)/case_zero.vvp -s tb_nlu_gate_case \
	  $(NLU_GATE_TB)/tb_nlu_gate_case.v $(NLU_GATE_MACROS) $(NLU_GATE_NETLIST) $(ZERO_START_MODELS) \
	  $(GATE_EXTRA)
	ulimit -v $(GATE_MEM_KB) && vvp -n $(NLU_GATE)/case_zero.vvp +case=$(NLU_GATE)/case \
	  | tee $(NLU_GATE)/case_zero.log
	grep -q '^TEST PASSED' $(NLU_GATE)/case_zero.log

# the same descriptors with every flop and macro starting unknown
nlu-gate-test-x: nlu-gate-netlist $(NLU_GATE)/case/case.hex
	ulimit -v $(GATE_MEM_KB) && $(NLU_IVERILOG) -o $(NLU_GATE)/case_x.vvp -s tb_nlu_gate_case \
	  $(NLU_GATE_TB)/tb_nlu_gate_case.v $(NLU_GATE_MACROS) $(NLU_GATE_NETLIST) $(CELL_MODELS) \
	  $(GATE_EXTRA)
	ulimit -v $(GATE_MEM_KB) && vvp -n $(NLU_GATE)/case_x.vvp +case=$(NLU_GATE)/case \
	  | tee $(NLU_GATE)/case_x.log
	grep -q '^TEST PASSED' $(NLU_GATE)/case_x.log

# known control outputs in reset and after it, from an unknown start
nlu-gate-reset: nlu-gate-netlist
	mkdir -p $(NLU_GATE)
	ulimit -v $(GATE_MEM_KB) && $(NLU_IVERILOG) -o $(NLU_GATE)/reset_x.vvp -s tb_nlu_reset_x \
	  $(NLU_GATE_TB)/tb_nlu_reset_x.v $(NLU_GATE_MACROS) $(NLU_GATE_NETLIST) $(CELL_MODELS) \
	  $(GATE_EXTRA)
	ulimit -v $(GATE_MEM_KB) && vvp -n $(NLU_GATE)/reset_x.vvp | tee $(NLU_GATE)/reset_x.log
	grep -q '^TEST PASSED' $(NLU_GATE)/reset_x.log
