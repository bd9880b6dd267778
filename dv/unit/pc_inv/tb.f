+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/pc
-f rtl/common/files.f
rtl/pc/bz_pc_inv_ucode.v
rtl/pc/bz_pc_inv_front.v
rtl/pc/bz_pc_inv_eng.v
rtl/pc/bz_pc_inv.v
dv/checkers/bz_pc_inv_eng_chk.sv
dv/checkers/bz_pc_inv_chk.sv
dv/unit/pc_inv/bz_pc_inv_tb.sv
