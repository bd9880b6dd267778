-f rtl/estimator.f
+incdir+rtl/pc
rtl/common/bz_mul.v
rtl/common/bz_cmul.v
rtl/common/bz_recip_table.v
rtl/common/bz_recip.v
-f rtl/pc/files.f
dv/tb/bz_tb_text_pkg.sv
dv/checkers/bz_ce_top_chk.sv
dv/checkers/bz_ce_ctrl_chk.sv
dv/checkers/bz_ce_in_chk.sv
dv/checkers/bz_ce_idft_chk.sv
dv/checkers/bz_ce_noise_chk.sv
dv/checkers/bz_ce_dft_chk.sv
dv/checkers/bz_ce_out_chk.sv
dv/checkers/bz_ce_fft_chk.sv
dv/checkers/bz_ce_cover_chk.sv
dv/checkers/bz_ce_formal_props_chk.sv
dv/checkers/bz_pc_top_chk.sv
dv/checkers/bz_pc_ctrl_chk.sv
dv/checkers/bz_pc_load_chk.sv
dv/checkers/bz_pc_inv_chk.sv
dv/checkers/bz_pc_inv_eng_chk.sv
dv/checkers/bz_pc_pow_chk.sv
dv/checkers/bz_pc_sym_chk.sv
dv/checkers/bz_pc_ant_chk.sv
dv/checkers/bz_pc_cover_chk.sv
dv/tb/bz_tb_apb_master.sv
dv/ce_tb/bz_ce_tb_sb.sv
dv/pc_tb/bz_pc_tb_src.sv
dv/pc_tb/bz_pc_tb_ant_sink.sv
dv/pc_tb/bz_pc_tb_sb.sv
dv/pc_chain/bz_pc_chain_tb.sv
