# Scalar unit test

SCAL_TEST_DIR := $(BUILD)/scal-test
SCAL_SEED ?= 1
SCAL_FILES := dv/unit/scal/tb.f

.PHONY: test-scal

test: test-scal

# Events of the four handles fall in the same few cycles, so that Lu waits
# for the reciprocals behind IG and B. The second run starts from a random
# state.
test-scal:
	mkdir -p $(SCAL_TEST_DIR)
	PYTHONPATH=dv/model $(PYTHON) dv/unit/scal/gen_scal_vectors.py --out $(SCAL_TEST_DIR) --seed $(SCAL_SEED)
	$(call sim_cmd,$(SCAL_FILES),bz_seq_scal_tb,$(SCAL_SEED),+VEC=$(SCAL_TEST_DIR))
	$(call sim_cmd,$(SCAL_FILES),bz_seq_scal_tb,$(SCAL_SEED),$(SIM_RANDOM_INIT_OPT)$(SCAL_SEED) +VEC=$(SCAL_TEST_DIR))
