+incdir+rtl/include
+incdir+rtl/common
rtl/common/bz_rst_sync.v
rtl/common/bz_ram_sp.v
rtl/common/bz_ram_dp.v
rtl/common/bz_fifo.v
rtl/common/bz_recip_table.v
rtl/common/bz_recip.v
rtl/common/bz_mul.v
rtl/common/bz_cmul.v
-f rtl/ctrl/files.f
-f rtl/chan/files.f
-f rtl/mf/files.f
-f rtl/seq/files.f
-f rtl/solver/files.f
-f rtl/xform/files.f
-f rtl/demap/files.f
rtl/top/bz_central_top.v
