# Precoder reference model: tests, case generation and accuracy

PC_MODEL_ENV := PYTHONPATH=dv/pc_model:dv/model
PC_MODEL_SRC := $(wildcard dv/pc_model/pcmodel/*.py) dv/pc_model/gen.py $(wildcard dv/model/bzmodel/*.py)
PC_CASES := $(basename $(notdir $(wildcard dv/tests/cases/pc/*.json)))
PC_CASE_OUT ?= $(BUILD)/pc_model/cases
PC_INV_OUT ?= $(BUILD)/pc_model/inv
PC_INV_COUNT ?= 1000
PC_INV_SEED ?= 1

.PHONY: test-pc-model pc-cases pc-inv-vectors measure-pc-accuracy

test-pc-model:
	$(PC_MODEL_ENV) $(PYTHON) -m pytest -q -p no:cacheprovider dv/pc_model/tests

# meta.json is written last, so it stands for the whole case folder
$(PC_CASE_OUT)/%/meta.json: dv/tests/cases/pc/%.json $(PC_MODEL_SRC)
	$(PC_MODEL_ENV) $(PYTHON) dv/pc_model/gen.py --case $< --out $(@D)

pc-cases: $(foreach c,$(PC_CASES),$(PC_CASE_OUT)/$(c)/meta.json)

pc-inv-vectors:
	$(PC_MODEL_ENV) $(PYTHON) dv/pc_model/gen_inv.py --count $(PC_INV_COUNT) --seed $(PC_INV_SEED) --out $(PC_INV_OUT)

measure-pc-accuracy:
	mkdir -p $(BUILD)/pc_accuracy
	$(PC_MODEL_ENV) $(PYTHON) dv/pc_model/measure.py --jobs 2 --out $(BUILD)/pc_accuracy/accuracy.txt
