# Combiner progress: every awaited frame starts or is erased within
# LATE_TIMEOUT + 2 cycles and a started frame beats or ends within
# LATE_TIMEOUT + 1, bounded at depth 40 for timeouts 0 to 3

[tasks]
progress

[options]
mode bmc
depth 40
timeout 900

[engines]
abc bmc3

[script]
read_slang -I . --top bz_comb_fv bz_fifo.v bz_comb_lane.v bz_comb_dp.v bz_comb.v bz_comb_fv.sv
prep -flatten -top bz_comb_fv

[files]
../../rtl/include/bz_defs.vh
../../rtl/comb/bz_comb.vh
../../rtl/common/bz_fifo.v
../../rtl/comb/bz_comb_lane.v
../../rtl/comb/bz_comb_dp.v
../../rtl/comb/bz_comb.v
bz_comb_fv.sv
