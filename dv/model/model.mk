# Reference model tests and accuracy measurement

MODEL_ENV := PYTHONPATH=dv/model

.PHONY: test-model measure-accuracy

test-model:
	$(MODEL_ENV) $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests

measure-accuracy:
	mkdir -p $(BUILD)/model
	$(MODEL_ENV) $(PYTHON) dv/model/measure.py --out $(BUILD)/model/accuracy.txt
