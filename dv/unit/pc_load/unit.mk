# Precoder loader unit test and lint

PC_LOAD_TEST_DIR := $(BUILD)/pc_load
PC_LOAD_PYPATH ?= dv/pc_model:dv/model
PC_LOAD_GEN = PYTHONPATH=$(PC_LOAD_PYPATH) $(PYTHON) dv/unit/pc_load/gen_pc_load_vectors.py
PC_LOAD_TB := dv/unit/pc_load/tb.f
PC_LOAD_RTL := dv/unit/pc_load/rtl.f

.PHONY: test-pc-load lint-pc-load

test: test-pc-load
lint: lint-pc-load

# Loaded slots at every N with an always-valid source and ready sinks, where
# no beat inside a packet may wait; every framing error with the same; then
# random mixes with gaps, a slow inverse, slow record takers and late
# releases, one from a random register state; and many short slots behind
# slow takers, which must fill the record and token queues.
test-pc-load:
	mkdir -p $(PC_LOAD_TEST_DIR)
	$(PC_LOAD_GEN) --out $(PC_LOAD_TEST_DIR)/basic --scenario basic --seed 1
	$(PC_LOAD_GEN) --out $(PC_LOAD_TEST_DIR)/errors --scenario errors --seed 2
	$(PC_LOAD_GEN) --out $(PC_LOAD_TEST_DIR)/random3 --scenario random --seed 3
	$(PC_LOAD_GEN) --out $(PC_LOAD_TEST_DIR)/random4 --scenario random --seed 4
	$(PC_LOAD_GEN) --out $(PC_LOAD_TEST_DIR)/crowd --scenario crowd --seed 5
	$(call sim_cmd,$(PC_LOAD_TB),bz_pc_load_tb,1,+vecdir=$(PC_LOAD_TEST_DIR)/basic +seed=1 +rate)
	$(call sim_cmd,$(PC_LOAD_TB),bz_pc_load_tb,2,+vecdir=$(PC_LOAD_TEST_DIR)/errors +seed=2 +rate)
	$(call sim_cmd,$(PC_LOAD_TB),bz_pc_load_tb,3,+vecdir=$(PC_LOAD_TEST_DIR)/random3 +seed=3 +gap=20 +inv_stall=30 +sym_stall=50 +release=200)
	$(call sim_cmd,$(PC_LOAD_TB),bz_pc_load_tb,4,$(SIM_RANDOM_INIT_OPT)4 +vecdir=$(PC_LOAD_TEST_DIR)/random4 +seed=4 +gap=5 +inv_stall=60 +sym_stall=90 +release=400)
	$(call sim_cmd,$(PC_LOAD_TB),bz_pc_load_tb,5,+vecdir=$(PC_LOAD_TEST_DIR)/crowd +seed=5 +inv_stall=90 +sym_stall=99 +release=3000 +expect_full)

lint-pc-load:
	$(VERILATOR) --lint-only -Wall -f $(PC_LOAD_RTL) --top-module bz_pc_load
	$(SLANG) -q -f $(PC_LOAD_RTL) --top bz_pc_load
	$(SYNTH_LINT) --top bz_pc_load -f $(PC_LOAD_RTL)
