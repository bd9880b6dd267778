rtl/ce/bz_ce_mul.v
rtl/ce/bz_ce_fft_sdf.v
rtl/ce/bz_ce_fft_post.v
rtl/ce/bz_ce_fft.v
rtl/ce/bz_ce_zc_rom.v
rtl/ce/bz_ce_in_lane.v
rtl/ce/bz_ce_in.v
rtl/ce/bz_ce_ctrl.v
rtl/ce/bz_ce_idft.v
rtl/ce/bz_ce_noise.v
rtl/ce/bz_ce_dft.v
rtl/ce/bz_ce_out.v
rtl/ce/bz_ce_top.v
