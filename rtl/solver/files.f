+incdir+rtl/common
+incdir+rtl/solver
rtl/solver/bz_sol_delay.v
rtl/solver/bz_sol_shrnd.v
rtl/solver/bz_sol_hold.v
rtl/solver/bz_sol_front.v
rtl/solver/bz_sol_upd.v
rtl/solver/bz_sol_col.v
rtl/solver/bz_sol_back.v
rtl/solver/bz_sol_io.v
rtl/solver/bz_solver.v
