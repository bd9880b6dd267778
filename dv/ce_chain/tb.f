-f rtl/central.f
+incdir+rtl/ce
-f rtl/ce/files.f
dv/tb/bz_tb_text_pkg.sv
dv/checkers/bz_central_chk.sv
dv/checkers/bz_chan_chk.sv
dv/checkers/bz_ctrl_chk.sv
dv/checkers/bz_demap_chk.sv
dv/checkers/bz_mf_chk.sv
dv/checkers/bz_seq_chk.sv
dv/checkers/bz_seq_scal_chk.sv
dv/checkers/bz_solver_chk.sv
dv/checkers/bz_xform_chk.sv
dv/checkers/bz_top_chk.sv
dv/checkers/bz_formal_props_chk.sv
dv/checkers/bz_cover_chk.sv
dv/checkers/bz_ce_top_chk.sv
dv/checkers/bz_ce_ctrl_chk.sv
dv/checkers/bz_ce_in_chk.sv
dv/checkers/bz_ce_idft_chk.sv
dv/checkers/bz_ce_noise_chk.sv
dv/checkers/bz_ce_dft_chk.sv
dv/checkers/bz_ce_fft_chk.sv
dv/checkers/bz_ce_out_chk.sv
dv/checkers/bz_ce_formal_props_chk.sv
dv/tb/bz_tb_apb_master.sv
dv/tb/bz_tb_axis_src.sv
dv/tb/bz_tb_llr_sink.sv
dv/tb/bz_tb_llr_sb.sv
dv/ce_tb/bz_ce_tb_pil_src.sv
dv/ce_tb/bz_ce_tb_sb.sv
dv/ce_chain/bz_ce_chain_tb.sv
