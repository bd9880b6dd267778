+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/pc
rtl/common/bz_ram_sp.v
rtl/common/bz_fifo.v
rtl/common/bz_mul.v
rtl/common/bz_cmul.v
rtl/common/macros/fakeram7_2048x39.v
rtl/pc/bz_pc_load_gram.v
rtl/pc/bz_pc_load_norm.v
rtl/pc/bz_pc_load_hram.v
rtl/pc/bz_pc_load.v
