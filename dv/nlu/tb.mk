# the nonlinear unit's top-level testbench, at most NLU_JOBS simulations at once
NLU_JOBS ?= 2
NLU_RUN := $(PYTHON) dv/nlu/tb/run_nlu.py --jobs $(NLU_JOBS)

.PHONY: nlu-test nlu-perf nlu-coverage nlu-soak

nlu-test:
	$(NLU_RUN)

nlu-perf:
	$(NLU_RUN) --perf

nlu-coverage:
	$(NLU_RUN) --coverage

# random runs on more seeds, outside CI
NLU_SOAK_SEEDS ?= 200
NLU_SOAK_BASE ?= 1000

nlu-soak:
	$(NLU_RUN) --soak $(NLU_SOAK_SEEDS) --soak-base $(NLU_SOAK_BASE) 'nlu_rand_*'
