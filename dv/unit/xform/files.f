+incdir+rtl/include
-f rtl/common/files.f
-f rtl/xform/files.f
dv/checkers/bz_xform_chk.sv
dv/unit/xform/tb_xform.sv
