-f rtl/common/files.f
-f rtl/seq/files.f
dv/checkers/bz_seq_scal_chk.sv
dv/unit/scal/bz_seq_scal_tb.sv
