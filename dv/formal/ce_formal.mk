# Formal proofs of the estimator's queues, memory ownership and one-port RAM
# banks, one SymbiYosys task a result file. Each task must end in PASS; a
# failed, undecided or timed-out proof fails the target.

BUILD ?= build
SBY ?= sby
CE_FORMAL_DIR := dv/formal
CE_FORMAL_BUILD := $(abspath $(BUILD))/formal-ce
CE_FORMAL_JOBS := bz_ce_ctrl@queue bz_ce_ctrl@status bz_ce_ctrl@range bz_ce_in@prove \
	bz_ce_idft@prove bz_ce_idft@status bz_ce_dft@prove bz_ce_out@prove
CE_FORMAL_RESULTS := $(addprefix $(CE_FORMAL_BUILD)/,$(addsuffix .result,$(CE_FORMAL_JOBS)))

.PHONY: formal-ce formal-ce-force

ce_formal_file = $(word 1,$(subst @, ,$*))
ce_formal_task = $(word 2,$(subst @, ,$*))

$(CE_FORMAL_BUILD)/%.result: formal-ce-force
	@mkdir -p $(@D)
	@if cd $(CE_FORMAL_DIR) && $(SBY) -f -d $(CE_FORMAL_BUILD)/$* $(ce_formal_file).sby \
	  $(ce_formal_task) > $(CE_FORMAL_BUILD)/$*.log 2>&1; \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $* ($$(grep -o 'Elapsed clock time.*' $(CE_FORMAL_BUILD)/$*.log | tail -1))"

formal-ce: $(CE_FORMAL_RESULTS)
	@pass=$$(grep -l PASS $(CE_FORMAL_RESULTS) | wc -l); total=$(words $(CE_FORMAL_RESULTS)); \
	echo "formal-ce: $$pass passed, $$((total - pass)) failed"; \
	[ $$pass -eq $$total ]
