rtl/pc/bz_pc_rsqrt_table.v
rtl/pc/bz_pc_ctrl.v
rtl/pc/bz_pc_load.v
rtl/pc/bz_pc_inv.v
rtl/pc/bz_pc_pow.v
rtl/pc/bz_pc_sym_dp.v
rtl/pc/bz_pc_sym.v
rtl/pc/bz_pc_ant.v
rtl/pc/bz_pc_top.v
