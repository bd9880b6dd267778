# Precoder power unit test and lint

PC_POW_TEST_DIR := $(BUILD)/pc_pow
PC_POW_GEN := PYTHONPATH=dv/pc_model:dv/model $(PYTHON) dv/unit/pc_pow/gen_pc_pow_vectors.py
PC_POW_FILES := dv/unit/pc_pow/files.f
PC_POW_RTL := dv/unit/pc_pow/rtl.f

.PHONY: test-pc-pow lint-pc-pow

test: test-pc-pow
lint: lint-pc-pow

# Mixed slots (masked users, erased and skipped slots, a skipped slot right
# behind a beta step, all-zero power, ties
# within a lane and across lanes, extreme limits, a step-down, A words over
# the whole range so that w18 saturates) with back-to-back tokens, then with
# random gaps, and two N = 256 slots from a random state
test-pc-pow:
	mkdir -p $(PC_POW_TEST_DIR)
	$(PC_POW_GEN) --out $(PC_POW_TEST_DIR)/mixed --scenario mixed --seed 1
	$(PC_POW_GEN) --out $(PC_POW_TEST_DIR)/long --scenario long --seed 2
	$(call sim_cmd,$(PC_POW_FILES),bz_pc_pow_tb,1,+vecdir=$(PC_POW_TEST_DIR)/mixed +gaps=0)
	$(call sim_cmd,$(PC_POW_FILES),bz_pc_pow_tb,2,+vecdir=$(PC_POW_TEST_DIR)/mixed +gaps=1)
	$(call sim_cmd,$(PC_POW_FILES),bz_pc_pow_tb,3,+vecdir=$(PC_POW_TEST_DIR)/mixed +gaps=2)
	$(call sim_cmd,$(PC_POW_FILES),bz_pc_pow_tb,4,$(SIM_RANDOM_INIT_OPT)4 +vecdir=$(PC_POW_TEST_DIR)/long +gaps=0)

lint-pc-pow:
	$(VERILATOR) --lint-only -Wall -f $(PC_POW_RTL) --top-module bz_pc_pow
	$(SLANG) -q -f $(PC_POW_RTL) --top bz_pc_pow
