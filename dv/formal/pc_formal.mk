# Formal proofs of the precoder, one SymbiYosys task a result file. Each task
# must end in PASS; a failed, undecided or timed-out proof fails the target.

BUILD ?= build
SBY ?= sby
PC_FORMAL_DIR := dv/formal
PC_FORMAL_BUILD := $(abspath $(BUILD))/formal-pc
PC_FORMAL_JOBS := bz_pc_ctrl@queue bz_pc_ctrl@status bz_pc_ctrl@limit \
	bz_pc_load@use bz_pc_load@tokens bz_pc_load@banks bz_pc_inv@abuf \
	bz_pc_ant@packets bz_pc_ant@headers
PC_FORMAL_RESULTS := $(addprefix $(PC_FORMAL_BUILD)/,$(addsuffix .result,$(PC_FORMAL_JOBS)))

.PHONY: formal-pc formal-pc-force

pc_formal_file = $(word 1,$(subst @, ,$*))
pc_formal_task = $(word 2,$(subst @, ,$*))

$(PC_FORMAL_BUILD)/%.result: formal-pc-force
	@mkdir -p $(@D)
	@if cd $(PC_FORMAL_DIR) && $(SBY) -f -d $(PC_FORMAL_BUILD)/$* $(pc_formal_file).sby \
	  $(pc_formal_task) > $(PC_FORMAL_BUILD)/$*.log 2>&1; \
	then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $* ($$(grep -o 'Elapsed clock time.*' $(PC_FORMAL_BUILD)/$*.log | tail -1))"

formal-pc: $(PC_FORMAL_RESULTS)
	@pass=$$(grep -l PASS $(PC_FORMAL_RESULTS) | wc -l); total=$(words $(PC_FORMAL_RESULTS)); \
	echo "formal-pc: $$pass passed, $$((total - pass)) failed"; \
	[ $$pass -eq $$total ]
