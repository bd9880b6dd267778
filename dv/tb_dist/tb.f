-f rtl/distributed.f
dv/tb/bz_tb_text_pkg.sv
dv/checkers/bz_chan_chk.sv
dv/checkers/bz_comb_chk.sv
dv/checkers/bz_ctrl_chk.sv
dv/checkers/bz_demap_chk.sv
dv/checkers/bz_seq_chk.sv
dv/checkers/bz_seq_scal_chk.sv
dv/checkers/bz_solver_chk.sv
dv/checkers/bz_xform_chk.sv
dv/checkers/bz_dist_port_chk.sv
dv/tb/bz_tb_apb_master.sv
dv/tb/bz_tb_llr_sink.sv
dv/tb/bz_tb_llr_sb.sv
dv/tb/bz_tb_reset_mon.sv
dv/tb_dist/bz_tbd_pkg.sv
dv/tb_dist/bz_tbd_ru_src.sv
dv/tb_dist/bz_tbd.sv
