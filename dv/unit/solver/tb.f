-f rtl/common/files.f
-f rtl/solver/files.f
dv/checkers/bz_solver_chk.sv
dv/unit/solver/bz_solver_tb.sv
