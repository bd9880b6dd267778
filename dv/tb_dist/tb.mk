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
# mid-traffic and then runs the case again from the start.
DIST_RESET_CASES ?= dist_skew dist_drop_g
DIST_RUNS ?= $(DIST_CASES) $(addsuffix @reset,$(filter $(DIST_CASES),$(DIST_RESET_CASES)))

# Per-case plusargs. The skewed case runs its LLR sink at 40 % ready.
DIST_ARGS_dist_skew := +ready_pct=40

DIST_RESULTS = $(addprefix $(DIST_BUILD)/runs/,$(addsuffix .result,$(DIST_RUNS)))
DIST_STAMPS = $(addprefix $(DIST_BUILD)/gen/,$(addsuffix .stamp,$(DIST_CASES)))
dist_case = $(firstword $(subst @, ,$(1)))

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
	  $(call sim_cmd,$(DIST_FILELIST),$(DIST_TOP),$(DIST_SEED),$(SIM_RANDOM_INIT_OPT)$(DIST_SEED) \
	    +case_dir=$(DIST_CASES_DIR)/$$name +case=$$name +seed=$(DIST_SEED) \
	    $(if $(findstring @reset,$*),+reset_test) $(DIST_ARGS_$(call dist_case,$*))) \
	  > $(DIST_BUILD)/runs/$*.log 2>&1 && grep -q "case $$name: PASSED" $(DIST_BUILD)/runs/$*.log; \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*"

test-dist: $(DIST_RESULTS)
	@pass=$$(grep -l PASS $(DIST_RESULTS) | wc -l); total=$(words $(DIST_RESULTS)); \
	echo "$$pass passed, $$((total - pass)) failed"; \
	[ $$pass -eq $$total ]

include dv/tb_dist/perf.mk
