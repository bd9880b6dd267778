// Solver-local widths, bus layouts and pipeline timing

// verilator lint_off UNUSEDPARAM  // every module takes a subset

// Exact sums: below 2^39 in magnitude (A or r times 2^12 plus up to 16
// products of 18 x 18 bits), so they never wrap
localparam integer BZ_SOL_ACC_W = 40;
localparam integer BZ_SOL_CACC_W = 2 * BZ_SOL_ACC_W;
localparam integer BZ_SOL_PROD_W = 36;
localparam integer BZ_SOL_TACC_W = 38;
localparam integer BZ_SOL_DIAG_W = 17;

// Lower triangle with diagonal (P), strictly lower (L), rows x right-hand
// sides (X: columns 0..7 of L^-1 and r in column 8)
localparam integer BZ_SOL_NTRI = 36;
localparam integer BZ_SOL_NLOW = 28;
localparam integer BZ_SOL_NRHS = 9;
localparam integer BZ_SOL_RHS_R = 8;
localparam integer BZ_SOL_P_W = BZ_SOL_NTRI * BZ_SOL_CACC_W;
localparam integer BZ_SOL_X_W = BZ_NUSR * BZ_SOL_NRHS * BZ_SOL_CACC_W;
localparam integer BZ_SOL_L_W = BZ_SOL_NLOW * BZ_CPLX_W;
localparam integer BZ_SOL_T_W = BZ_NUSR * BZ_SOL_TACC_W;
localparam integer BZ_SOL_LM_W = BZ_NUSR * BZ_SOL_DIAG_W;
localparam integer BZ_SOL_QEXP_W = 3;
localparam integer BZ_SOL_QX_W = BZ_NUSR * BZ_SOL_QEXP_W;

// Rounding offsets folded into the sums
localparam [11:0] BZ_SOL_HALF12 = 12'h800;
localparam [11:0] BZ_SOL_HALF7 = 12'h040;

// Stage counts: front end to column 0, per LDL column, back substitution
localparam integer BZ_SOL_FRONT_LAT = 8;
localparam integer BZ_SOL_COL_LAT = 14;
localparam integer BZ_SOL_BACK_LAT = 22;
localparam integer BZ_SOL_LAT = BZ_SOL_FRONT_LAT + BZ_NUSR * BZ_SOL_COL_LAT + BZ_SOL_BACK_LAT + 1;

// verilator lint_on UNUSEDPARAM
