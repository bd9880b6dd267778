// Combiner local widths and state encodings

// verilator lint_off UNUSEDPARAM

// Skew FIFO per radio unit
localparam integer COMB_BEAT_W = BZ_RU_W + 1;
localparam integer COMB_FIFO_DEPTH = 32;
localparam integer COMB_FIFO_AW = 5;

// Frame header and payload
localparam integer COMB_KIND_W = 2;
localparam integer COMB_VAL_W = 18;
localparam integer COMB_NVAL = 4;
localparam integer COMB_HALF_W = COMB_VAL_W + 1;
localparam integer COMB_SUM_W = COMB_VAL_W + 2;
localparam integer COMB_WIDE_W = COMB_SUM_W + 31;
// Combined G entries handed to the normalize path. At s = 15 every value
// beyond 33 signed bits gives a saturated mantissa, so we saturate to 33 bits
// and lose nothing. At 32 bits sums between 2^31 and 2^32 would be cut short.
localparam integer COMB_G_W = BZ_GACC_W + 1;
localparam integer COMB_ZHALF_W = COMB_SUM_W + 1;
localparam integer COMB_ZWIDE_W = BZ_MANT_W + 32;
localparam integer COMB_J_W = 5;
localparam integer COMB_K_W = 8;
localparam [COMB_J_W-1:0] COMB_G_JLAST = 5'd17;
localparam [COMB_J_W-1:0] COMB_Z_JLAST = 5'd4;
localparam integer COMB_NDIAG_BEATS = BZ_NUSR / 2;

// Subcarrier words. Both start with the subcarrier's exponent. G holds the
// unsigned diagonals, then the real and imaginary parts of each off-diagonal,
// z the real and imaginary parts of each user.
localparam integer COMB_EXP_W = 5;
localparam integer COMB_GDIAG_LSB = 8;
localparam integer COMB_GDIAG_W = 17;
localparam integer COMB_GOFF_LSB = COMB_GDIAG_LSB + BZ_NUSR * COMB_GDIAG_W;
localparam integer COMB_GENTRY = BZ_NUSR + 2 * BZ_NOFF;
localparam integer COMB_GBEATS = 18;
localparam integer COMB_ZFIELD_LSB = 8;
localparam integer COMB_ZENTRY = 2 * BZ_NUSR;
localparam integer COMB_ZBEATS = 5;

// Cursors and buffers
localparam integer COMB_GBUF_W = 2;
localparam [COMB_GBUF_W-1:0] COMB_GBUF_LAST = 2'd2;
localparam integer COMB_ZBUF_W = 2;
localparam integer COMB_PEND_W = 3;
localparam integer COMB_QIDX_W = 2;

localparam [1:0] COMB_LD_IDLE = 2'd0;
localparam [1:0] COMB_LD_OPEN = 2'd1;
localparam [1:0] COMB_LD_DRAIN = 2'd2;

localparam [1:0] COMB_IN_SLOT = 2'd0;
localparam [1:0] COMB_IN_OPEN = 2'd1;
localparam [1:0] COMB_IN_CLOSE = 2'd2;

// A later frame starts the timer of the awaited one after at most one G frame
// at line rate, 18N + 1 cycles
localparam integer COMB_AGE_W = 13;
localparam [COMB_AGE_W-1:0] COMB_AGE_N64 = 13'd1153;
localparam [COMB_AGE_W-1:0] COMB_AGE_N128 = 13'd2305;
localparam [COMB_AGE_W-1:0] COMB_AGE_N256 = 13'd4609;

// Lockstep alignment
localparam [1:0] COMB_AL_IDLE = 2'd0;
localparam [1:0] COMB_AL_WAIT = 2'd1;
localparam [1:0] COMB_AL_PAY = 2'd2;

// Block contexts waiting for the sequencer
localparam integer COMB_CTXQ_W = BZ_BCTX_W + COMB_ZBUF_W;
localparam integer COMB_CTXQ_DEPTH = 4;
localparam integer COMB_CTXQ_AW = 2;

// verilator lint_on UNUSEDPARAM
