# Chained test of the estimator into the detector's central build

CHAIN_BUILD := $(BUILD)/ce_chain
CHAIN_CASES_DIR := $(CHAIN_BUILD)/cases
CHAIN_CASE_SRC := dv/tests/cases/chain
CHAIN_FILELIST := dv/ce_chain/tb.f
CHAIN_TOP := bz_ce_chain_tb
CHAIN_GEN := $(PYTHON) dv/ce_chain/gen_chain.py
CHAIN_MODEL_SRC := dv/ce_chain/gen_chain.py $(wildcard dv/ce_model/cemodel/*.py dv/model/bzmodel/*.py)

# Every case runs once with the LLR sink of its meta.json. A run is
# CASE@SEED, or CASE@SEED@SINK to force the sink (ready, random, freeze).
ifndef CHAIN_CASES
CHAIN_CASES := $(sort $(basename $(notdir $(wildcard $(CHAIN_CASE_SRC)/*.json))))
endif
CHAIN_SEED ?= 1
CHAIN_EXTRA_RUNS ?=
CHAIN_RUNS ?= $(foreach c,$(CHAIN_CASES),$(c)@$(CHAIN_SEED)) $(CHAIN_EXTRA_RUNS)

CHAIN_RESULTS := $(addprefix $(CHAIN_BUILD)/runs/,$(addsuffix .result,$(CHAIN_RUNS)))
CHAIN_STAMPS := $(addprefix $(CHAIN_BUILD)/gen/,$(addsuffix .stamp,$(sort $(foreach r,$(CHAIN_RUNS),$(firstword $(subst @, ,$(r)))))))

.PHONY: test-ce-chain chain-force

# Case generation. A failed generation leaves no stamp, so its runs fail and
# the next make tries again.
$(CHAIN_BUILD)/gen/%.stamp: $(CHAIN_CASE_SRC)/%.json $(CHAIN_MODEL_SRC)
	@mkdir -p $(@D) $(CHAIN_CASES_DIR)
	@rm -rf $(CHAIN_CASES_DIR)/$*
	@if $(CHAIN_GEN) --case $< --out $(CHAIN_CASES_DIR)/$* > $(CHAIN_BUILD)/gen/$*.log 2>&1; \
	then touch $@; else echo "generation of $* failed, see $(CHAIN_BUILD)/gen/$*.log"; fi

# Fields of a run name, inside a run's recipe
chain_case = $(word 1,$(subst @, ,$*))
chain_seed = $(word 2,$(subst @, ,$*))
chain_sink_forced = $(word 3,$(subst @, ,$*))

chain_meta = $$($(PYTHON) -c "import json; m = json.load(open('$(CHAIN_CASES_DIR)/$(chain_case)/meta.json')); print($(1))" 2>/dev/null || echo $(2))
chain_sink = $(or $(chain_sink_forced),$(call chain_meta,m.get('sink_mode') or 'random',random))

chain_run_args = +case_dir=$(CHAIN_CASES_DIR)/$(chain_case) +case=$(chain_case) +sink=$(chain_sink) \
	+seed=$(chain_seed) +cycle_limit=$(call chain_meta,int(m['cycle_limit']),0)

# One simulation from a random initial state. The run passes when the
# simulator exits 0 and the testbench printed its PASSED line.
$(CHAIN_BUILD)/runs/%.result: chain-force | $(CHAIN_STAMPS)
	@mkdir -p $(@D)
	@if [ -f $(CHAIN_BUILD)/gen/$(chain_case).stamp ] && \
	  $(call sim_cmd,$(CHAIN_FILELIST),$(CHAIN_TOP),$(chain_seed),$(SIM_RANDOM_INIT_OPT)$(chain_seed) $(chain_run_args)) \
	  > $(@:.result=.log) 2>&1 && grep -q "case $(chain_case): PASSED" $(@:.result=.log); \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*"

test-ce-chain: $(CHAIN_RESULTS)
	@pass=0; fail=0; \
	for r in $(CHAIN_RESULTS); do \
	  if grep -q PASS $$r; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "failed: $$(basename $$r .result), see $${r%.result}.log"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
