-f dv/tb/tb.f
dv/checkers/bz_perf_chk.sv
