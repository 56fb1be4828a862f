.PHONY: nlu-model-test

# the model's self-tests, which also generate every case of the nonlinear unit
nlu-model-test:
	$(PYTHON) -m pytest -q dv/nlu/model
