# the nonlinear unit's top-level testbench, at most NLU_JOBS simulations at once
NLU_JOBS ?= 2
NLU_RUN := $(PYTHON) dv/nlu/tb/run_nlu.py --jobs $(NLU_JOBS)

.PHONY: nlu-test nlu-perf nlu-coverage

nlu-test:
	$(NLU_RUN)

nlu-perf:
	$(NLU_RUN) --perf

nlu-coverage:
	$(NLU_RUN) --coverage
