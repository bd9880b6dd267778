+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/pc
rtl/common/bz_fifo.v
rtl/common/bz_mul.v
rtl/common/bz_cmul.v
rtl/pc/bz_pc_sym_dp.v
rtl/pc/bz_pc_sym.v
rtl/pc/bz_pc_ant.v
dv/checkers/bz_pc_sym_chk.sv
dv/checkers/bz_pc_ant_chk.sv
dv/unit/pc_sym/bz_pc_sym_tb.sv
