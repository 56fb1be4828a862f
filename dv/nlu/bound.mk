PYTHON ?= python3

.PHONY: nlu-bound

# the model's enumerations against 60-digit values, the generated tables against their
# generator, then the RTL stages against the model
nlu-bound:
	$(PYTHON) dv/nlu/model/bound.py
	$(PYTHON) dv/nlu/bound/gen_exp_tables.py --check
	$(MAKE) --no-print-directory unit-nlu-eval
