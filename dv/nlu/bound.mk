PYTHON ?= python3

.PHONY: nlu-bound

# the model's enumerations against 60-digit values, the generated tables against their
# generator, then the RTL stages against the model; every part runs even after a failure
nlu-bound:
	@status=0; \
	$(PYTHON) dv/nlu/model/bound.py || status=1; \
	$(PYTHON) dv/nlu/bound/gen_exp_tables.py --check || status=1; \
	$(MAKE) --no-print-directory unit-nlu-eval || status=1; \
	if [ $$status -ne 0 ]; then echo "nlu-bound: FAIL"; else echo "nlu-bound: PASS"; fi; \
	exit $$status
