+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/pc
rtl/common/bz_mul.v
rtl/common/bz_cmul.v
rtl/pc/bz_pc_rsqrt_table.v
rtl/pc/bz_pc_pow_pass.v
rtl/pc/bz_pc_pow_acc.v
rtl/pc/bz_pc_pow_cmp.v
rtl/pc/bz_pc_pow_rsqrt.v
rtl/pc/bz_pc_pow_check.v
rtl/pc/bz_pc_pow_beta.v
rtl/pc/bz_pc_pow.v
