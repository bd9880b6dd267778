+incdir+rtl/comb
rtl/comb/bz_comb_lane.v
rtl/comb/bz_comb_dp.v
rtl/comb/bz_comb.v
