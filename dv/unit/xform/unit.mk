# Transform engine unit test

XFORM_TEST_DIR := $(BUILD)/xform-test
XFORM_GEN := $(PYTHON) dv/unit/xform/gen_xform_vectors.py
XFORM_FILES := dv/unit/xform/files.f

.PHONY: test-xform

test: test-xform

# Full-rate streams and drains check the latency budget. The switch runs send
# frames of different N back to back at full rate, so that every change of N
# meets the least spacing. The mixed runs add IDFT stalls, demapper stalls,
# solver gaps, N changes and full-scale frames, and the last two start from a
# random state and reset in mid-traffic.
test-xform:
	mkdir -p $(XFORM_TEST_DIR)
	$(XFORM_GEN) --out $(XFORM_TEST_DIR)/stream --scenario stream --seed 1
	$(XFORM_GEN) --out $(XFORM_TEST_DIR)/drain --scenario drain --seed 2
	$(XFORM_GEN) --out $(XFORM_TEST_DIR)/switch8 --scenario switch --seed 8
	$(XFORM_GEN) --out $(XFORM_TEST_DIR)/switch9 --scenario switch --seed 9
	$(XFORM_GEN) --out $(XFORM_TEST_DIR)/mixed3 --scenario mixed --seed 3
	$(XFORM_GEN) --out $(XFORM_TEST_DIR)/mixed4 --scenario mixed --seed 4
	$(XFORM_GEN) --out $(XFORM_TEST_DIR)/mixed5 --scenario mixed --seed 5
	$(call sim_cmd,$(XFORM_FILES),tb_xform,1,+vecdir=$(XFORM_TEST_DIR)/stream +check_latency=1)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,2,+vecdir=$(XFORM_TEST_DIR)/drain +check_latency=1)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,8,+vecdir=$(XFORM_TEST_DIR)/switch8 +check_latency=1)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,9,+vecdir=$(XFORM_TEST_DIR)/switch9 +stall_pct=10 +dm_gap_pct=10)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,3,+vecdir=$(XFORM_TEST_DIR)/mixed3 +stall_pct=30 +sol_gap_pct=20 +dm_gap_pct=20)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,4,+vecdir=$(XFORM_TEST_DIR)/mixed4 +stall_pct=70 +sol_gap_pct=5 +dm_gap_pct=50)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,5,+vecdir=$(XFORM_TEST_DIR)/mixed5 +stall_pct=5 +sol_gap_pct=60 +dm_gap_pct=5)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,6,$(SIM_RANDOM_INIT_OPT)6 +vecdir=$(XFORM_TEST_DIR)/mixed3 +stall_pct=20 +dm_gap_pct=10)
	$(call sim_cmd,$(XFORM_FILES),tb_xform,7,+vecdir=$(XFORM_TEST_DIR)/mixed4 +stall_pct=20 +dm_gap_pct=10 +reset_cycle=2600)
