// Shared widths, formats and record fields of the downlink precoder
// Included inside every precoder module body, after the port list.

// Every module takes a subset of these, so unused ones are expected
// verilator lint_off UNUSEDPARAM

// Array sizes
localparam integer PC_NANT = 64;
localparam integer PC_NUSR = 8;
localparam integer PC_NGRP = 8;
localparam integer PC_NOFF = 28;
localparam integer PC_NMAX = 256;
localparam integer PC_LOG2NMAX = 8;
localparam integer PC_QDEPTH = 4;
localparam integer PC_STAT_DEPTH = 4;
localparam integer PC_NPAIR = 2;
localparam integer PC_BLOCKS_MAX = 14;

// N codes
localparam [1:0] PC_N64 = 2'd0;
localparam [1:0] PC_N128 = 2'd1;
localparam [1:0] PC_N256 = 2'd2;

// Stream widths
localparam integer PC_AXIS_W = 256;
localparam integer PC_LANE_W = 32;
localparam integer PC_CHN_W = 12;
localparam integer PC_SYM_W = 16;
localparam integer PC_OUT_W = 16;
localparam integer PC_TAG_W = 4;
localparam integer PC_BLK_W = 4;
localparam integer PC_CHN_TUSER_W = 4;
localparam integer PC_SYM_TUSER_W = 8;
localparam integer PC_ANT_TUSER_W = 9;
localparam integer PC_ANT_ERASED_BIT = 8;

// Descriptor fields
localparam integer PC_NCODE_W = 2;
localparam integer PC_MASK_W = 8;
localparam integer PC_ALPHA_W = 24;
localparam integer PC_LIMIT_W = 16;
localparam integer PC_ANT_IDX_W = 6;

// Descriptor record: {alpha, mask, blocks, ncode, tag}
localparam integer PC_DESC_TAG_LSB = 0;
localparam integer PC_DESC_NCODE_LSB = 4;
localparam integer PC_DESC_BLOCKS_LSB = 6;
localparam integer PC_DESC_MASK_LSB = 10;
localparam integer PC_DESC_ALPHA_LSB = 18;
localparam integer PC_DESC_W = 42;

// Slot record from the loader to the symbols unit:
// {erased, pair, mask, blocks, ncode, tag}
localparam integer PC_SLOT_TAG_LSB = 0;
localparam integer PC_SLOT_NCODE_LSB = 4;
localparam integer PC_SLOT_BLOCKS_LSB = 6;
localparam integer PC_SLOT_MASK_LSB = 10;
localparam integer PC_SLOT_PAIR_BIT = 18;
localparam integer PC_SLOT_ERASED_BIT = 19;
localparam integer PC_SLOT_W = 20;

// Subcarrier token from the loader through the inverse to the power pass:
// {abort, last, first, pair, ncode, tag, k}
localparam integer PC_TOK_K_LSB = 0;
localparam integer PC_TOK_TAG_LSB = 8;
localparam integer PC_TOK_NCODE_LSB = 12;
localparam integer PC_TOK_PAIR_BIT = 14;
localparam integer PC_TOK_FIRST_BIT = 15;
localparam integer PC_TOK_LAST_BIT = 16;
localparam integer PC_TOK_ABORT_BIT = 17;
localparam integer PC_TOK_W = 18;

// Channel word of one antenna in an H plane bank: user u at
// [24u+11:24u] (I) and [24u+23:24u+12] (Q)
localparam integer PC_HCPLX_W = 24;
localparam integer PC_HWORD_W = 192;
localparam integer PC_HROW_W = 1536;
localparam integer PC_HADDR_W = 11;

// Regularized Gram word: cd[u] UQ17.0 at [17u+16:17u], co[o] Q17.0 complex
// at 136 + 36o (I low, Q high), block exponent s at [1147:1144]
localparam integer PC_CD_W = 17;
localparam integer PC_CO_W = 18;
localparam integer PC_C_EXP_W = 4;
localparam integer PC_C_CO_LSB = 136;
localparam integer PC_C_EXP_LSB = 1144;
localparam integer PC_CWORD_W = 1148;

// A buffer word: Am[u][u] Q17.0 at [18u+17:18u], Am off-diagonal o Q17.0
// complex at 144 + 36o (I low, Q high), ea (7-bit two's complement) at
// [1158:1152]
localparam integer PC_AM_W = 18;
localparam integer PC_A_OFF_LSB = 144;
localparam integer PC_EA_W = 7;
localparam integer PC_A_EA_LSB = 1152;
localparam integer PC_AWORD_W = 1159;
localparam integer PC_AADDR_W = 8;

// Accumulators and exponents of the power pass
localparam integer PC_ACC_W = 56;
localparam integer PC_R_W = 8;
localparam signed [7:0] PC_R_START = -8'sd128;

// beta: bm UQ16.0 in [2^15, 2^16), be 8-bit two's complement
localparam integer PC_BM_W = 16;
localparam integer PC_BE_W = 8;
localparam [15:0] PC_BM_MAX = 16'hFFFF;
localparam signed [7:0] PC_BE_MAX = 8'sd127;
localparam signed [7:0] PC_BE_MIN = -8'sd128;

// Status entry: {be, bm, erased, tag, antenna}
localparam integer PC_ST_ANT_LSB = 0;
localparam integer PC_ST_TAG_LSB = 6;
localparam integer PC_ST_ERASED_BIT = 10;
localparam integer PC_ST_BM_LSB = 11;
localparam integer PC_ST_BE_LSB = 27;
localparam integer PC_ST_W = 35;

// Symbols to antennas: u18[u] Q17.0 complex at [36u+35:36u] (I low),
// output shift F (7-bit two's complement, -16 to 40)
localparam integer PC_U_W = 18;
localparam integer PC_UVEC_W = 288;
localparam integer PC_F_W = 7;
localparam signed [6:0] PC_F_MIN = -7'sd16;
localparam signed [6:0] PC_F_MAX = 7'sd40;

// Fixed read latency of the H plane and A buffer ports, grant to data
localparam integer PC_RD_LAT = 2;

// Full-scale diagonal of a masked user
localparam [16:0] PC_MASKED_DIAG = 17'h1FFFF;

// verilator lint_on UNUSEDPARAM
