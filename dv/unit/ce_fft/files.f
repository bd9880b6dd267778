-f dv/unit/ce_fft/rtl.f
dv/checkers/bz_ce_fft_chk.sv
dv/unit/ce_fft/bz_ce_fft_tb_lane.sv
dv/unit/ce_fft/bz_ce_fft_tb.sv
