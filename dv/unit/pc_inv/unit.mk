# Precoder inverse unit test: the micro-op table replayed against its
# generator, model vectors (random, then edge cases) at full rate and with
# gaps, and the error bound on the RTL's A words

PC_INV_TEST_DIR := $(BUILD)/pc-inv-test
PC_INV_COUNT ?= 1000
PC_INV_EXTRA ?= 300
PC_INV_SEED ?= 1
PC_INV_MODEL ?= dv/pc_model
PC_INV_PYPATH = PYTHONPATH=$(PC_INV_MODEL):dv/model

.PHONY: test-pc-inv check-pc-inv-ucode

test: test-pc-inv

check-pc-inv-ucode:
	mkdir -p $(PC_INV_TEST_DIR)
	$(PYTHON) scripts/gen_pc_inv_ucode.py --check 300 --seed $(PC_INV_SEED) --out $(PC_INV_TEST_DIR)/bz_pc_inv_ucode.v
	diff -q rtl/pc/bz_pc_inv_ucode.v $(PC_INV_TEST_DIR)/bz_pc_inv_ucode.v

test-pc-inv: check-pc-inv-ucode
	$(PC_INV_PYPATH) $(PYTHON) $(PC_INV_MODEL)/gen_inv.py --count $(PC_INV_COUNT) --seed $(PC_INV_SEED) --out $(PC_INV_TEST_DIR)
	$(PC_INV_PYPATH) $(PYTHON) dv/unit/pc_inv/gen_extra.py --count $(PC_INV_EXTRA) --seed $(PC_INV_SEED) --out $(PC_INV_TEST_DIR)
	$(call sim_cmd,dv/unit/pc_inv/tb.f,bz_pc_inv_tb,$(PC_INV_SEED),+VEC=$(PC_INV_TEST_DIR) +GAPS=0)
	$(call sim_cmd,dv/unit/pc_inv/tb.f,bz_pc_inv_tb,$(PC_INV_SEED),+VEC=$(PC_INV_TEST_DIR) +GAPS=1)
	$(call sim_cmd,dv/unit/pc_inv/tb.f,bz_pc_inv_tb,$(PC_INV_SEED),$(SIM_RANDOM_INIT_OPT)$(PC_INV_SEED) +VEC=$(PC_INV_TEST_DIR) +GAPS=1)
	$(PC_INV_PYPATH) $(PYTHON) dv/unit/pc_inv/check_bound.py --vec $(PC_INV_TEST_DIR) \
		--rtl $(PC_INV_TEST_DIR)/rtl_out.txt --rtl $(PC_INV_TEST_DIR)/rtl_out_gaps.txt
