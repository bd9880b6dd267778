-f dv/unit/pc_load/rtl.f
dv/checkers/bz_pc_load_chk.sv
dv/unit/pc_load/bz_pc_load_tb.sv
