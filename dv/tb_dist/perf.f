-f dv/tb_dist/tb.f
dv/checkers/bz_perf_chk.sv
