-f dv/unit/pc_pow/rtl.f
dv/checkers/bz_pc_pow_chk.sv
dv/unit/pc_pow/bz_pc_pow_tb.sv
