# Estimator transform lane unit test and lint

CE_FFT_TEST_DIR := $(BUILD)/ce_fft
CE_FFT_GEN := PYTHONPATH=dv/model:dv/ce_model $(PYTHON) dv/unit/ce_fft/gen_ce_fft_vectors.py
CE_FFT_FILES := dv/unit/ce_fft/files.f
CE_FFT_RTL := dv/unit/ce_fft/rtl.f

.PHONY: test-ce-fft lint-ce-fft

test: test-ce-fft
lint: lint-ce-fft

# Directed frames at every N, long back-to-back runs, and random gaps with
# changes of N after a drain. Each run drives a forward and an inverse lane;
# the last two start from a random state.
test-ce-fft:
	mkdir -p $(CE_FFT_TEST_DIR)
	$(CE_FFT_GEN) --out $(CE_FFT_TEST_DIR)/directed --scenario directed --seed 1 --frames 36
	$(CE_FFT_GEN) --out $(CE_FFT_TEST_DIR)/b2b --scenario b2b --seed 2 --frames 48
	$(CE_FFT_GEN) --out $(CE_FFT_TEST_DIR)/gaps3 --scenario gaps --seed 3 --frames 64
	$(CE_FFT_GEN) --out $(CE_FFT_TEST_DIR)/gaps4 --scenario gaps --seed 4 --frames 64
	$(call sim_cmd,$(CE_FFT_FILES),bz_ce_fft_tb,1,+vecdir=$(CE_FFT_TEST_DIR)/directed)
	$(call sim_cmd,$(CE_FFT_FILES),bz_ce_fft_tb,2,+vecdir=$(CE_FFT_TEST_DIR)/b2b)
	$(call sim_cmd,$(CE_FFT_FILES),bz_ce_fft_tb,3,$(SIM_RANDOM_INIT_OPT)3 +vecdir=$(CE_FFT_TEST_DIR)/gaps3)
	$(call sim_cmd,$(CE_FFT_FILES),bz_ce_fft_tb,4,$(SIM_RANDOM_INIT_OPT)4 +vecdir=$(CE_FFT_TEST_DIR)/gaps4)

lint-ce-fft:
	$(VERILATOR) --lint-only -Wall -f $(CE_FFT_RTL) --top-module bz_ce_fft -GINVERSE=0
	$(VERILATOR) --lint-only -Wall -f $(CE_FFT_RTL) --top-module bz_ce_fft -GINVERSE=1
	$(SLANG) -q -f $(CE_FFT_RTL) --top bz_ce_fft -G INVERSE=0
	$(SLANG) -q -f $(CE_FFT_RTL) --top bz_ce_fft -G INVERSE=1
	$(SYNTH_LINT) --top bz_ce_fft -f $(CE_FFT_RTL)
