+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/ce
rtl/common/bz_rst_sync.v
rtl/common/bz_ram_sp.v
rtl/common/bz_ram_dp.v
rtl/common/bz_fifo.v
rtl/ctrl/bz_ctrl_counter.v
rtl/xform/bz_xf_twiddle_rom.v
-f rtl/ce/files.f
