+incdir+rtl/mf
rtl/mf/bz_mf_dp.v
rtl/mf/bz_mf.v
