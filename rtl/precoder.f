+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/pc
rtl/common/bz_rst_sync.v
rtl/common/bz_ram_sp.v
rtl/common/bz_ram_dp.v
rtl/common/bz_fifo.v
rtl/common/bz_mul.v
rtl/common/bz_cmul.v
rtl/common/bz_recip_table.v
rtl/common/bz_recip.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_64x25.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeram_256x128.v
rtl/common/macros/fakeram_256x64.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/ctrl/bz_ctrl_counter.v
-f rtl/pc/files.f
