# Top-level testbench of the distributed build

DIST_BUILD := $(BUILD)/dtb
DIST_CASES_DIR := $(BUILD)/dist-cases
DIST_FILELIST := dv/tb_dist/tb.f
DIST_TOP := bz_tbd
DIST_GEN := PYTHONPATH=dv/model $(PYTHON) dv/model/gen_ru.py
DIST_MODEL_SRC := $(wildcard dv/model/gen.py dv/model/gen_ru.py dv/model/bzmodel/*.py)

DIST_CASES ?= $(sort $(basename $(notdir $(wildcard dv/tests/cases/dist_*.json))))
DIST_SEED ?= 1

# Every case runs once. A run named CASE@reset also resets the block in
# mid-traffic and then runs the case again from the start. A run named
# CASE@shortE@SEED holds its power-up reset low across only E rising edges
# and starts from the random state of its own seed.
DIST_RESET_CASES ?= dist_skew dist_drop_g

# Two and three edges are the shortest resets the interface allows, each
# from eight starting states of its own
DIST_SHORT_RESET_RUNS ?= $(foreach s,1 2 3 4 5 6 7 8,dist_smoke@short2@$(s)) \
	$(foreach s,9 10 11 12 13 14 15 16,dist_smoke@short3@$(s))
DIST_RUNS ?= $(DIST_CASES) $(addsuffix @reset,$(filter $(DIST_CASES),$(DIST_RESET_CASES))) \
	$(foreach r,$(DIST_SHORT_RESET_RUNS),$(if $(filter $(call dist_case,$(r)),$(DIST_CASES)),$(r)))

# Per-case plusargs. The skewed case runs its LLR sink at 40 % ready.
DIST_ARGS_dist_skew := +ready_pct=40

DIST_RESULTS = $(addprefix $(DIST_BUILD)/runs/,$(addsuffix .result,$(DIST_RUNS)))
DIST_STAMPS = $(addprefix $(DIST_BUILD)/gen/,$(addsuffix .stamp,$(DIST_CASES)))

# Fields of a run name
dist_case = $(firstword $(subst @, ,$(1)))
dist_mode = $(word 2,$(subst @, ,$(1)))
dist_seed = $(or $(word 3,$(subst @, ,$(1))),$(DIST_SEED))
dist_run_args = +case_dir=$(DIST_CASES_DIR)/$(call dist_case,$(1)) +case=$(call dist_case,$(1)) \
	+seed=$(call dist_seed,$(1)) $(if $(filter reset,$(call dist_mode,$(1))),+reset_test) \
	$(if $(filter short%,$(call dist_mode,$(1))),+power_reset_edges=$(patsubst short%,%,$(call dist_mode,$(1)))) \
	$(DIST_ARGS_$(call dist_case,$(1)))

.PHONY: test-dist dist-force
.PRECIOUS: $(DIST_BUILD)/gen/%.stamp

# A failed generation leaves no stamp, so the run fails and the next make
# tries again.
$(DIST_BUILD)/gen/%.stamp: dv/tests/cases/%.json $(DIST_MODEL_SRC)
	@mkdir -p $(@D) $(DIST_CASES_DIR)
	@rm -rf $(DIST_CASES_DIR)/$* $@
	@if $(DIST_GEN) --case $< --out $(DIST_CASES_DIR)/$* > $(DIST_BUILD)/gen/$*.log 2>&1; \
	then touch $@; else echo "generation of $* failed, see $(DIST_BUILD)/gen/$*.log"; fi

# One simulation from a random initial state. It passes when the simulator
# exits 0 and the testbench printed its PASSED line.
$(DIST_BUILD)/runs/%.result: dist-force | $(DIST_STAMPS)
	@mkdir -p $(@D)
	@name=$(call dist_case,$*); \
	if [ -f $(DIST_BUILD)/gen/$$name.stamp ] && \
	  $(call sim_cmd,$(DIST_FILELIST),$(DIST_TOP),$(call dist_seed,$*), \
	    $(SIM_RANDOM_INIT_OPT)$(call dist_seed,$*) $(call dist_run_args,$*)) \
	  > $(DIST_BUILD)/runs/$*.log 2>&1 && grep -q "case $$name: PASSED" $(DIST_BUILD)/runs/$*.log; \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*"

test-dist: $(DIST_RESULTS)
	@pass=$$(grep -l PASS $(DIST_RESULTS) | wc -l); total=$(words $(DIST_RESULTS)); \
	echo "$$pass passed, $$((total - pass)) failed"; \
	[ $$pass -eq $$total ]

include dv/tb_dist/perf.mk
