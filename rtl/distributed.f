+incdir+rtl/include
+incdir+rtl/common
-f rtl/common/files.f
-f rtl/ctrl/files.f
-f rtl/chan/files.f
-f rtl/comb/files.f
-f rtl/seq/files.f
-f rtl/solver/files.f
-f rtl/xform/files.f
-f rtl/demap/files.f
rtl/top/bz_distributed_top.v
