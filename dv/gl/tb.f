dv/tb/bz_tb_text_pkg.sv
dv/checkers/bz_top_chk.sv
dv/checkers/bz_stream_chk.sv
dv/tb/bz_tb_apb_master.sv
dv/tb/bz_tb_reset_mon.sv
dv/tb/bz_tb_axis_src.sv
dv/tb/bz_tb_llr_sink.sv
dv/tb/bz_tb_llr_sb.sv
dv/tb/bz_tb_monitor.sv
dv/tb/bz_tb.sv
