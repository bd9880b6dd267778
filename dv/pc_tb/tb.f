+incdir+rtl/pc
+incdir+rtl/common
-f rtl/precoder.f
dv/tb/bz_tb_text_pkg.sv
dv/checkers/bz_pc_top_chk.sv
dv/checkers/bz_pc_stream_chk.sv
dv/checkers/bz_pc_ctrl_chk.sv
dv/checkers/bz_pc_load_chk.sv
dv/checkers/bz_pc_inv_chk.sv
dv/checkers/bz_pc_inv_eng_chk.sv
dv/checkers/bz_pc_pow_chk.sv
dv/checkers/bz_pc_sym_chk.sv
dv/checkers/bz_pc_ant_chk.sv
dv/checkers/bz_pc_inv_props_chk.sv
dv/checkers/bz_pc_formal_props_chk.sv
dv/checkers/bz_pc_cover_chk.sv
dv/tb/bz_tb_apb_master.sv
dv/tb/bz_tb_reset_mon.sv
dv/pc_tb/bz_pc_tb_src.sv
dv/pc_tb/bz_pc_tb_ant_sink.sv
dv/pc_tb/bz_pc_tb_sb.sv
dv/pc_tb/bz_pc_tb.sv
