# Chained test of the estimator into the precoder

PC_CHAIN_BUILD := $(BUILD)/pc_chain
PC_CHAIN_CASES_DIR := $(PC_CHAIN_BUILD)/cases
PC_CHAIN_CASE_SRC := dv/tests/cases/pc/chain
PC_CHAIN_FILELIST ?= dv/pc_chain/tb.f
PC_CHAIN_TOP := bz_pc_chain_tb
PC_CHAIN_GEN := $(PYTHON) dv/pc_chain/gen_chain.py
PC_CHAIN_MODEL_SRC := dv/pc_chain/gen_chain.py $(wildcard dv/ce_model/cemodel/*.py dv/pc_model/pcmodel/*.py)

# Every case runs once with the antenna sink of its meta.json. A run is
# CASE@SEED, or CASE@SEED@SINK to force the sink (ready, random, stretch).
ifndef PC_CHAIN_CASES
PC_CHAIN_CASES := $(sort $(basename $(notdir $(wildcard $(PC_CHAIN_CASE_SRC)/*.json))))
endif
PC_CHAIN_SEED ?= 1
PC_CHAIN_EXTRA_RUNS ?=
PC_CHAIN_RUNS ?= $(foreach c,$(PC_CHAIN_CASES),$(c)@$(PC_CHAIN_SEED)) $(PC_CHAIN_EXTRA_RUNS)

PC_CHAIN_RESULTS := $(addprefix $(PC_CHAIN_BUILD)/runs/,$(addsuffix .result,$(PC_CHAIN_RUNS)))
PC_CHAIN_STAMPS := $(addprefix $(PC_CHAIN_BUILD)/gen/,$(addsuffix .stamp,$(sort $(foreach r,$(PC_CHAIN_RUNS),$(firstword $(subst @, ,$(r)))))))

.PHONY: test-pc-chain pc-chain-force

# Case generation. A failed generation leaves no stamp, so its runs fail and
# the next make tries again.
$(PC_CHAIN_BUILD)/gen/%.stamp: $(PC_CHAIN_CASE_SRC)/%.json $(PC_CHAIN_MODEL_SRC)
	@mkdir -p $(@D) $(PC_CHAIN_CASES_DIR)
	@rm -rf $(PC_CHAIN_CASES_DIR)/$*
	@if $(PC_CHAIN_GEN) --case $< --out $(PC_CHAIN_CASES_DIR)/$* > $(PC_CHAIN_BUILD)/gen/$*.log 2>&1; \
	then touch $@; else echo "generation of $* failed, see $(PC_CHAIN_BUILD)/gen/$*.log"; fi

# Fields of a run name, inside a run's recipe
pc_chain_case = $(word 1,$(subst @, ,$*))
pc_chain_seed = $(word 2,$(subst @, ,$*))
pc_chain_sink_forced = $(word 3,$(subst @, ,$*))

pc_chain_meta = $$($(PYTHON) -c "import json; m = json.load(open('$(PC_CHAIN_CASES_DIR)/$(pc_chain_case)/meta.json')); print($(1))" 2>/dev/null || echo $(2))
pc_chain_sink = $(or $(pc_chain_sink_forced),$(call pc_chain_meta,m.get('sink_mode') or 'random',random))

pc_chain_run_args = +case_dir=$(PC_CHAIN_CASES_DIR)/$(pc_chain_case) +case=$(pc_chain_case) \
	+sink=$(pc_chain_sink) +seed=$(pc_chain_seed) +cycle_limit=$(call pc_chain_meta,int(m['cycle_limit']),0)

# One simulation from a random initial state. The run passes when the
# simulator exits 0, the testbench printed its PASSED line and the log holds
# no simulator error, so a failed assertion of a bound unit checker, which the
# testbench does not count, still fails the run.
$(PC_CHAIN_BUILD)/runs/%.result: pc-chain-force | $(PC_CHAIN_STAMPS)
	@mkdir -p $(@D)
	@if [ -f $(PC_CHAIN_BUILD)/gen/$(pc_chain_case).stamp ] && \
	  $(call sim_cmd,$(PC_CHAIN_FILELIST),$(PC_CHAIN_TOP),$(pc_chain_seed),$(SIM_RANDOM_INIT_OPT)$(pc_chain_seed) $(SIM_STOP_AFTER_OPT) $(PC_TB_ERROR_LIMIT) $(pc_chain_run_args)) \
	  > $(@:.result=.log) 2>&1 && grep -q "case $(pc_chain_case): PASSED" $(@:.result=.log) && \
	  ! grep -Eq "$(SIM_ERROR_RE)" $(@:.result=.log); \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*"

test-pc-chain: $(PC_CHAIN_RESULTS)
	@pass=0; fail=0; \
	for r in $(PC_CHAIN_RESULTS); do \
	  if grep -q PASS $$r; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "failed: $$(basename $$r .result), see $${r%.result}.log"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
