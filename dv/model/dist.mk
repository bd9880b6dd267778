# Accuracy of the distributed build, G and z combined from four radio units

.PHONY: measure-accuracy-dist

measure-accuracy-dist:
	mkdir -p $(BUILD)/model
	PYTHONPATH=dv/model $(PYTHON) dv/model/measure_ru.py --out $(BUILD)/model/accuracy_dist.txt
