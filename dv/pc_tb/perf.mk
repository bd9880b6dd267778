# Line-rate runs of the precoder: symbols paced at one block every
# (N + N/8) x 15.625 cycles, a channel source that is always valid and a ready
# sink, 50 blocks in six-block slots at each N, then N growing and shrinking
# between slots. Every beat is still checked against the model. The status
# FIFO is polled with one idle cycle between reads, so beta latency, from the
# slot's last channel beat to the poll that first shows its entry, is at most
# three cycles late.

PC_PERF_CASES := rate_n64 rate_n128 rate_n256 n_change
PC_PERF_TARGET := +status_poll=0 +max_beta_latency=1500 +max_ant_latency=150
PC_PERF_ARGS_rate_n64 := $(PC_PERF_TARGET) +max_sym_stall=0
PC_PERF_ARGS_rate_n128 := $(PC_PERF_TARGET) +max_sym_stall=0
PC_PERF_ARGS_rate_n256 := $(PC_PERF_TARGET) +max_sym_stall=0
PC_PERF_ARGS_n_change := $(PC_PERF_TARGET) +check_gap

.PHONY: measure-pc-perf

measure-pc-perf:
	@$(MAKE) test-pc-top BUILD=$(BUILD)/pc_perf PC_TB_CASE_SRC=dv/tests/cases/pc/perf \
	  PC_CASES="$(PC_PERF_CASES)" PC_EXTRA_RUNS= \
	  $(foreach c,$(PC_PERF_CASES),PC_TB_ARGS_$(c)="$(PC_PERF_ARGS_$(c))"); \
	status=$$?; \
	grep -h "^\[meas\]" $(foreach c,$(PC_PERF_CASES),$(BUILD)/pc_perf/pc_tb/runs/$(c)@$(PC_SEED).log); \
	exit $$status
