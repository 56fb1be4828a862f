ROOT ?= $(abspath .)
PYTHON ?= python3

NLU_EVAL_BUILD := $(ROOT)/build/nlu_eval
NLU_EVAL_SRC := $(ROOT)/dv/nlu/unit/eval
NLU_EVAL_SEED ?= 1
# more plusargs of the run, for example +error_limit=1 to end it at the first error
NLU_EVAL_ARGS ?=
NLU_EVAL_VECTORS := $(NLU_EVAL_BUILD)/vectors_s$(NLU_EVAL_SEED)
NLU_EVAL_SOURCES := \
	$(ROOT)/rtl/pkg/gw_pkg.sv \
	$(ROOT)/rtl/nlu/pkg/gw_nlu_pkg.sv \
	-F $(ROOT)/rtl/nlu/if/if.f \
	-F $(ROOT)/rtl/nlu/eval/eval.f \
	$(ROOT)/rtl/nlu/chk/gw_nlu_eval_chk.sv \
	$(NLU_EVAL_SRC)/tb_nlu_eval.sv

# make nlu-bound runs this test as its last part, so it stays out of UNIT_TESTS to keep CI
# from building it twice in one folder
.PHONY: unit-nlu-eval

# expected values from the model's stage functions, regenerated when the model changes
$(NLU_EVAL_VECTORS)/done: $(NLU_EVAL_SRC)/gen_vectors.py $(ROOT)/dv/nlu/model/nlu_num.py
	mkdir -p $(NLU_EVAL_VECTORS)
	$(PYTHON) $(NLU_EVAL_SRC)/gen_vectors.py $(NLU_EVAL_VECTORS) --seed $(NLU_EVAL_SEED)
	touch $@

unit-nlu-eval: $(NLU_EVAL_VECTORS)/done
	mkdir -p $(NLU_EVAL_BUILD)
	verilator --binary --timing --assert -O3 -Wno-fatal -Wno-lint -Wno-style -j 2 --build-jobs 2 \
	  --top-module tb_nlu_eval -Mdir $(NLU_EVAL_BUILD)/obj -o tb_nlu_eval $(NLU_EVAL_SOURCES) \
	  > $(NLU_EVAL_BUILD)/build.log 2>&1 || (tail -40 $(NLU_EVAL_BUILD)/build.log; exit 1)
	$(NLU_EVAL_BUILD)/obj/tb_nlu_eval +vectors=$(NLU_EVAL_VECTORS) +verilator+seed+$(NLU_EVAL_SEED) $(NLU_EVAL_ARGS) \
	  | tee $(NLU_EVAL_BUILD)/run.log
	grep -q '^PASS' $(NLU_EVAL_BUILD)/run.log
