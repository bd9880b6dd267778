rtl/pc/bz_pc_rsqrt_table.v
rtl/pc/bz_pc_ctrl.v
rtl/pc/bz_pc_load_gram.v
rtl/pc/bz_pc_load_norm.v
rtl/pc/bz_pc_load_hram.v
rtl/pc/bz_pc_load.v
rtl/pc/bz_pc_inv_ucode.v
rtl/pc/bz_pc_inv_front.v
rtl/pc/bz_pc_inv_eng.v
rtl/pc/bz_pc_inv.v
rtl/pc/bz_pc_pow_pass.v
rtl/pc/bz_pc_pow_acc.v
rtl/pc/bz_pc_pow_cmp.v
rtl/pc/bz_pc_pow_rsqrt.v
rtl/pc/bz_pc_pow_check.v
rtl/pc/bz_pc_pow_beta.v
rtl/pc/bz_pc_pow.v
rtl/pc/bz_pc_sym_dp.v
rtl/pc/bz_pc_sym.v
rtl/pc/bz_pc_ant.v
rtl/pc/bz_pc_top.v
