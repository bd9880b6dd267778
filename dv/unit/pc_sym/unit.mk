# Precoder symbols and antennas units test

PC_SYM_TEST_DIR := $(BUILD)/pc_sym
PC_SYM_PYTHONPATH ?= dv/pc_model:dv/model
PC_SYM_GEN := PYTHONPATH=$(PC_SYM_PYTHONPATH) $(PYTHON) dv/unit/pc_sym/gen_pc_sym_vectors.py
PC_SYM_FILES := dv/unit/pc_sym/files.f

.PHONY: test-pc-sym

test: test-pc-sym

# The line runs send six-block slots at each N one beat every 17 cycles to a
# ready sink, and check the block latency and that the symbol stream is never
# held back. The burst runs send blocks back to back into a stalling sink. The
# error and random runs cover the tag and index rules, wrong lengths and
# erased slots; two of them start from a random state.
test-pc-sym:
	mkdir -p $(PC_SYM_TEST_DIR)
	$(PC_SYM_GEN) --out $(PC_SYM_TEST_DIR)/line1 --scenario line --seed 1
	$(PC_SYM_GEN) --out $(PC_SYM_TEST_DIR)/burst2 --scenario burst --seed 2
	$(PC_SYM_GEN) --out $(PC_SYM_TEST_DIR)/burst3 --scenario burst --seed 3
	$(PC_SYM_GEN) --out $(PC_SYM_TEST_DIR)/errors4 --scenario errors --seed 4
	$(PC_SYM_GEN) --out $(PC_SYM_TEST_DIR)/random5 --scenario random --seed 5
	$(PC_SYM_GEN) --out $(PC_SYM_TEST_DIR)/random6 --scenario random --seed 6
	$(PC_SYM_GEN) --out $(PC_SYM_TEST_DIR)/random7 --scenario random --seed 7
	$(call sim_cmd,$(PC_SYM_FILES),bz_pc_sym_tb,1,+vecdir=$(PC_SYM_TEST_DIR)/line1 +check_latency=1 +check_rate=1)
	$(call sim_cmd,$(PC_SYM_FILES),bz_pc_sym_tb,2,+vecdir=$(PC_SYM_TEST_DIR)/burst2 +stall_pct=30)
	$(call sim_cmd,$(PC_SYM_FILES),bz_pc_sym_tb,3,+vecdir=$(PC_SYM_TEST_DIR)/burst3 +stall_pct=80)
	$(call sim_cmd,$(PC_SYM_FILES),bz_pc_sym_tb,4,+vecdir=$(PC_SYM_TEST_DIR)/errors4 +stall_pct=10)
	$(call sim_cmd,$(PC_SYM_FILES),bz_pc_sym_tb,5,+vecdir=$(PC_SYM_TEST_DIR)/random5 +stall_pct=50)
	$(call sim_cmd,$(PC_SYM_FILES),bz_pc_sym_tb,6,$(SIM_RANDOM_INIT_OPT)6 +vecdir=$(PC_SYM_TEST_DIR)/random6)
	$(call sim_cmd,$(PC_SYM_FILES),bz_pc_sym_tb,7,$(SIM_RANDOM_INIT_OPT)7 +vecdir=$(PC_SYM_TEST_DIR)/random7 +stall_pct=20)
