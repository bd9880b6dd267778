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
rtl/ctrl/bz_ctrl_counter.v
-f rtl/pc/files.f
