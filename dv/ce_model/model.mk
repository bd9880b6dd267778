# Estimator reference model: tests and case generation

CE_MODEL_ENV := PYTHONPATH=dv/ce_model:dv/model
CE_MODEL_SRC := $(wildcard dv/ce_model/cemodel/*.py) dv/ce_model/gen.py $(wildcard dv/model/bzmodel/*.py)
CE_CASES := $(basename $(notdir $(wildcard dv/tests/cases/ce/*.json)))
CE_CASE_OUT ?= $(BUILD)/ce_model/cases

.PHONY: test-ce-model ce-cases measure-ce-accuracy

test-ce-model:
	$(CE_MODEL_ENV) $(PYTHON) -m pytest -q -p no:cacheprovider dv/ce_model/tests

# meta.json is written last, so it stands for the whole case folder
$(CE_CASE_OUT)/%/meta.json: dv/tests/cases/ce/%.json $(CE_MODEL_SRC)
	$(CE_MODEL_ENV) $(PYTHON) dv/ce_model/gen.py --case $< --out $(@D)

ce-cases: $(foreach c,$(CE_CASES),$(CE_CASE_OUT)/$(c)/meta.json)

measure-ce-accuracy:
	mkdir -p $(BUILD)/ce_accuracy
	$(CE_MODEL_ENV) $(PYTHON) dv/ce_model/measure.py --jobs 2 --out $(BUILD)/ce_accuracy/accuracy.txt
