+incdir+rtl/include
+incdir+rtl/ce
dv/tb/bz_tb_text_pkg.sv
dv/checkers/bz_ce_top_chk.sv
dv/checkers/bz_ce_stream_chk.sv
dv/tb/bz_tb_apb_master.sv
dv/tb/bz_tb_reset_mon.sv
dv/ce_tb/bz_ce_tb_pil_src.sv
dv/ce_tb/bz_ce_tb_chn_sink.sv
dv/ce_tb/bz_ce_tb_sb.sv
dv/ce_tb/bz_ce_tb.sv
