# Formal proofs of the control blocks, one SymbiYosys task a result file. Each
# task must end in PASS; a failed, undecided or timed-out proof fails the target.
# The combiner's progress check is bounded, the others are full proofs.

BUILD ?= build
SBY ?= sby
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_JOBS := bz_ctrl_queue@prove bz_fifo@depth3 bz_fifo@depth4 bz_seq@prove \
	bz_demap_fifo@control bz_demap_fifo@order bz_comb@progress
FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_JOBS)))

.PHONY: formal formal-force

formal_file = $(word 1,$(subst @, ,$*))
formal_task = $(word 2,$(subst @, ,$*))

$(FORMAL_BUILD)/%.result: formal-force
	@mkdir -p $(@D)
	@if cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/$* $(formal_file).sby $(formal_task) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $* ($$(grep -o 'Elapsed clock time.*' $(FORMAL_BUILD)/$*.log | tail -1))"

formal: $(FORMAL_RESULTS)
	@pass=$$(grep -l PASS $(FORMAL_RESULTS) | wc -l); total=$(words $(FORMAL_RESULTS)); \
	echo "formal: $$pass passed, $$((total - pass)) failed"; \
	[ $$pass -eq $$total ]
