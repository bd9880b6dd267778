# Line-rate runs of the estimator: pilots paced over their block period, eight
# data blocks' time between slots, CP = 0 and N/8, a ready sink. Each run holds
# the targets of its N: no pilot backpressure, the last channel beat within the
# latency target of the last pilot beat, and at N = 256 the status entry within
# 5,000 cycles.

CE_PERF_CASES := rate_n64_cp0 rate_n64_cp8 rate_n128_cp0 rate_n128_cp16 rate_n256_cp0 rate_n256_cp32
CE_PERF_TARGET_64 := +max_pil_stall=0 +max_latency=10500
CE_PERF_TARGET_128 := +max_pil_stall=0 +max_latency=20500
CE_PERF_TARGET_256 := +max_pil_stall=0 +max_latency=40000 +max_noise_latency=5000


.PHONY: measure-ce-perf

ce_perf_size = $(word 2,$(subst _n, ,$(subst _cp, ,$(1))))
ce_perf_args = CE_TB_ARGS_$(1)="$(CE_PERF_TARGET_$(call ce_perf_size,$(1)))"

measure-ce-perf:
	$(MAKE) test-ce-top BUILD=$(BUILD)/ce_perf CE_TB_CASE_SRC=dv/tests/cases/ce/perf \
	  CE_CASES="$(CE_PERF_CASES)" CE_EXTRA_RUNS= \
	  $(foreach c,$(CE_PERF_CASES),$(call ce_perf_args,$(c)))
