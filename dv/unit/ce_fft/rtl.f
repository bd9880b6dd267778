+incdir+rtl/include
+incdir+rtl/ce
rtl/common/bz_ram_dp.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/xform/bz_xf_twiddle_rom.v
rtl/ce/bz_ce_mul.v
rtl/ce/bz_ce_fft_sdf.v
rtl/ce/bz_ce_fft_post.v
rtl/ce/bz_ce_fft.v
