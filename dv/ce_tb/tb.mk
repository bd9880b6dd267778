# Top-level testbench of the channel estimator

CE_TB_BUILD := $(BUILD)/ce_tb
CE_TB_CASES_DIR := $(CE_TB_BUILD)/cases
CE_TB_FILELIST := dv/ce_tb/tb.f
CE_TB_TOP := bz_ce_tb
CE_TB_CASE_SRC ?= dv/tests/cases/ce
CE_TB_GEN := $(PYTHON) dv/ce_model/gen.py
CE_TB_MODEL_SRC := $(wildcard dv/ce_model/*.py dv/ce_model/*/*.py)

# With CE_FAIL_FAST set, the first failed run stops make, which the mutant
# runs use to save time on a killed mutant.
CE_FAIL_FAST ?=

# Every case runs once with the sink of its meta.json. A run is CASE@SEED, or
# CASE@SEED@SINK to force the sink (random, ready). The extra runs take the
# reset case through all three release offsets (the seed modulo 3) and give
# other cases the other sink. The short power-up resets run from eight
# starting states each, because a flop left out of the reset shows only on
# some of them.
ifndef CE_CASES
CE_CASES := $(sort $(basename $(notdir $(wildcard $(CE_TB_CASE_SRC)/*.json))))
endif
CE_SEED ?= 1
CE_EXTRA_RUNS ?= reset_mid@2@random reset_mid@3@ready smoke@2@random status_full@2@random \
	sink_hold@2@ready back_to_back@2@ready pil_tag_ahead@2@random tag_wrap@2@random random_3@2@random \
	$(foreach s,2 3 4 5 6 7 8,reset_short_1@$(s) reset_short_2@$(s))
CE_RUNS ?= $(foreach c,$(CE_CASES),$(c)@$(CE_SEED)) \
	$(foreach r,$(CE_EXTRA_RUNS),$(if $(filter $(firstword $(subst @, ,$(r))),$(CE_CASES)),$(r)))

# Targets, judged only with the sink of the case: an idle estimator with a
# ready sink meets the N = 64 latency and status targets, and line-rate pilots
# see no backpressure.
CE_TB_ARGS_smoke := +max_latency=10500 +max_noise_latency=5000
CE_TB_ARGS_line_rate := +max_pil_stall=0

CE_TB_RESULTS := $(addprefix $(CE_TB_BUILD)/runs/,$(addsuffix .result,$(CE_RUNS)))
CE_TB_VL_RESULTS := $(addprefix $(CE_TB_BUILD)/vl-runs/,$(addsuffix .result,$(CE_RUNS)))
CE_TB_STAMPS := $(addprefix $(CE_TB_BUILD)/gen/,$(addsuffix .stamp,$(sort $(foreach r,$(CE_RUNS),$(firstword $(subst @, ,$(r)))))))

CE_TB_VL_DIR := $(CE_TB_BUILD)/verilator
CE_TB_VL_FLAGS ?=

.PHONY: test-ce-top test-ce-top-verilator ce-tb-force

# Case generation. A failed generation leaves no stamp, so its runs fail and
# the next make tries again.
$(CE_TB_BUILD)/gen/%.stamp: $(CE_TB_CASE_SRC)/%.json $(CE_TB_MODEL_SRC)
	@mkdir -p $(@D) $(CE_TB_CASES_DIR)
	@rm -rf $(CE_TB_CASES_DIR)/$*
	@if $(CE_TB_GEN) --case $< --out $(CE_TB_CASES_DIR)/$* > $(CE_TB_BUILD)/gen/$*.log 2>&1; \
	then touch $@; else echo "generation of $* failed, see $(CE_TB_BUILD)/gen/$*.log"; fi

# Fields of a run name, inside a run's recipe
ce_case = $(word 1,$(subst @, ,$*))
ce_seed = $(word 2,$(subst @, ,$*))
ce_sink_forced = $(word 3,$(subst @, ,$*))

ce_meta = $$($(PYTHON) -c "import json; m = json.load(open('$(CE_TB_CASES_DIR)/$(ce_case)/meta.json')); print($(1))" 2>/dev/null || echo $(2))
ce_cycle_limit = $(call ce_meta,int(m['cycle_limit']),0)
ce_sink = $(or $(ce_sink_forced),$(call ce_meta,m.get('sink') or m.get('sink_mode') or 'random',random))

ce_power_reset = $(call ce_meta,int(m.get('power_reset_edges', 0)),0)

ce_run_args = +case_dir=$(CE_TB_CASES_DIR)/$(ce_case) +case=$(ce_case) +sink=$(ce_sink) \
	+seed=$(ce_seed) +cycle_limit=$(ce_cycle_limit) +power_reset_edges=$(ce_power_reset) \
	$(if $(ce_sink_forced),,$(CE_TB_ARGS_$(ce_case)))

# One simulation from a random initial state. The run passes when the
# simulator exits 0 and the testbench printed its PASSED line.
$(CE_TB_BUILD)/runs/%.result: ce-tb-force | $(CE_TB_STAMPS)
	@mkdir -p $(@D)
	@if [ -f $(CE_TB_BUILD)/gen/$(ce_case).stamp ] && \
	  $(call sim_cmd,$(CE_TB_FILELIST),$(CE_TB_TOP),$(ce_seed),$(SIM_RANDOM_INIT_OPT)$(ce_seed) $(ce_run_args)) \
	  > $(@:.result=.log) 2>&1 && grep -q "case $(ce_case): PASSED" $(@:.result=.log); \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*"$(if $(CE_FAIL_FAST),; grep -q PASS $@)

ce_judge = pass=0; fail=0; \
	for r in $(1); do \
	  if grep -q PASS $$r; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "failed: $$(basename $$r .result), see $${r%.result}.log"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

test-ce-top: $(CE_TB_RESULTS)
	@$(call ce_judge,$(CE_TB_RESULTS))

# The same runs on a Verilator build, which later carries coverage
$(CE_TB_VL_DIR)/Vbz_ce_tb: ce-tb-force
	@mkdir -p $(CE_TB_VL_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 -Irtl/include \
	  -f $(CE_TB_FILELIST) --top-module $(CE_TB_TOP) -Mdir $(CE_TB_VL_DIR) -o Vbz_ce_tb \
	  $(CE_TB_VL_FLAGS) > $(CE_TB_VL_DIR)/build.log 2>&1 || (tail -40 $(CE_TB_VL_DIR)/build.log; false)

$(CE_TB_BUILD)/vl-runs/%.result: $(CE_TB_VL_DIR)/Vbz_ce_tb | $(CE_TB_STAMPS)
	@mkdir -p $(@D)
	@if [ -f $(CE_TB_BUILD)/gen/$(ce_case).stamp ] && \
	  $(CE_TB_VL_DIR)/Vbz_ce_tb +verilator+seed+$(ce_seed) +verilator+rand+reset+2 $(ce_run_args) \
	  > $(@:.result=.log) 2>&1 && grep -q "case $(ce_case): PASSED" $(@:.result=.log); \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $* (verilator)"

test-ce-top-verilator: $(CE_TB_VL_RESULTS)
	@$(call ce_judge,$(CE_TB_VL_RESULTS))
