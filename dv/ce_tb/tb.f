+incdir+rtl/ce
+incdir+rtl/common
-f rtl/estimator.f
dv/tb/bz_tb_text_pkg.sv
dv/checkers/bz_ce_top_chk.sv
dv/checkers/bz_ce_stream_chk.sv
dv/checkers/bz_ce_ctrl_chk.sv
dv/checkers/bz_ce_in_chk.sv
dv/checkers/bz_ce_idft_chk.sv
dv/checkers/bz_ce_noise_chk.sv
dv/checkers/bz_ce_dft_chk.sv
dv/checkers/bz_ce_out_chk.sv
dv/checkers/bz_ce_fft_chk.sv
dv/checkers/bz_ce_cover_chk.sv
dv/checkers/bz_ce_formal_props_chk.sv
dv/tb/bz_tb_apb_master.sv
dv/tb/bz_tb_reset_mon.sv
dv/ce_tb/bz_ce_tb_pil_src.sv
dv/ce_tb/bz_ce_tb_chn_sink.sv
dv/ce_tb/bz_ce_tb_sb.sv
dv/ce_tb/bz_ce_tb.sv
