// Shared widths, formats and field positions of Bronzite-IBDFE
// Included inside every module body, after the port list.

// Every module takes a subset of these, so unused ones are expected
// verilator lint_off UNUSEDPARAM

// Array sizes
localparam integer BZ_NANT = 64;
localparam integer BZ_NUSR = 8;
localparam integer BZ_NGRP = 8;
localparam integer BZ_NMAX = 256;
localparam integer BZ_LOG2NMAX = 8;
localparam integer BZ_NBLK_MAX = 14;
localparam integer BZ_NPASS_MAX = 4;
localparam integer BZ_NRU = 4;

// N codes
localparam [1:0] BZ_N64 = 2'd0;
localparam [1:0] BZ_N128 = 2'd1;
localparam [1:0] BZ_N256 = 2'd2;

// Modulation codes, bits per dimension = code + 1
localparam [1:0] BZ_MOD_QPSK = 2'd0;
localparam [1:0] BZ_MOD_16Q = 2'd1;
localparam [1:0] BZ_MOD_64Q = 2'd2;
localparam [1:0] BZ_MOD_256Q = 2'd3;

// Stream widths
localparam integer BZ_AXIS_W = 256;
localparam integer BZ_ANT_W = 16;
localparam integer BZ_CHN_W = 12;
localparam integer BZ_LANE_W = 32;
localparam integer BZ_TAG_W = 4;
localparam integer BZ_BLK_W = 4;
localparam integer BZ_ANT_TUSER_W = 8;
localparam integer BZ_CHN_TUSER_W = 4;
localparam integer BZ_LLR_W = 8;
localparam integer BZ_LLR_DATA_W = 64;
localparam integer BZ_LLR_TUSER_W = 9;
localparam integer BZ_LLR_TID_W = 3;
localparam integer BZ_RU_W = 64;

// H^H storage: one bank per user, word k*8+g holds 8 antennas
localparam integer BZ_H_WORD_W = 192;
localparam integer BZ_H_DEPTH = 2048;
localparam integer BZ_H_ADDR_W = 11;

// Block floating point of G and z
localparam integer BZ_MANT_W = 18;
localparam integer BZ_CPLX_W = 36;
localparam integer BZ_GEXP_W = 4;
localparam integer BZ_GACC_W = 32;
localparam integer BZ_ZACC_W = 36;
localparam integer BZ_NOFF = 28;
localparam integer BZ_GDIAG_W = BZ_NUSR * BZ_MANT_W;
localparam integer BZ_GOFF_W = BZ_NOFF * BZ_CPLX_W;
localparam integer BZ_G_W = BZ_GDIAG_W + BZ_GOFF_W + BZ_GEXP_W;
localparam integer BZ_Z_W = BZ_NUSR * BZ_CPLX_W;
localparam integer BZ_GMANT_TOP = 16;

// Solver formats
localparam integer BZ_L_FRAC = 12;
localparam integer BZ_SYM_FRAC = 14;
localparam integer BZ_LU_W = 24;
localparam integer BZ_T_W = 18;
localparam integer BZ_TSUM_W = 26;
localparam integer BZ_GAMMA_W = 18;
localparam integer BZ_GAMMA_FRAC = 17;
localparam integer BZ_GAMMA_MIN = 128;
localparam integer BZ_RHO_W = 16;
localparam integer BZ_RHO_MAX = 64881;
localparam integer BZ_PIVOT_SHIFT = 10;
localparam integer BZ_INACTIVE_DIAG = 16384;

// F18 scalar float: 17-bit mantissa in [2^16, 2^17), signed 8-bit exponent
localparam integer BZ_FM_W = 17;
localparam integer BZ_FE_W = 8;
localparam integer BZ_F_W = BZ_FM_W + BZ_FE_W;
localparam integer BZ_RECIP_IDX_W = 7;

// Demapper formats
localparam integer BZ_YG_FRAC = 11;
localparam integer BZ_LAMBDA_W = 20;
localparam integer BZ_SOFT_FRAC = 15;
localparam integer BZ_MEAN_FRAC = 12;
localparam integer BZ_RHOACC_W = 32;
localparam integer BZ_B_EXP_MAX = -3;

// Transform constants
localparam integer BZ_TW_FRAC = 16;
localparam integer BZ_IDFT_FIFO_DEPTH = 64;

// Block handles and buffers
localparam integer BZ_HDL_W = 2;
localparam integer BZ_NCTX = 4;
localparam integer BZ_NZBUF = 4;
localparam integer BZ_NXBUF = 2;
localparam integer BZ_NSBUF = 3;
localparam integer BZ_NGBUF = 3;
localparam integer BZ_NPLANE = 2;
localparam integer BZ_QDEPTH = 4;

// Descriptor record, packed
localparam integer BZ_D_NCODE_LSB = 0;
localparam integer BZ_D_CP_LSB = 2;
localparam integer BZ_D_CP_W = 9;
localparam integer BZ_D_PASS_LSB = 11;
localparam integer BZ_D_PASS_W = 3;
localparam integer BZ_D_NBLK_LSB = 14;
localparam integer BZ_D_MASK_LSB = 18;
localparam integer BZ_D_MOD_LSB = 26;
localparam integer BZ_D_NOISE_LSB = 42;
localparam integer BZ_D_TAG_LSB = 58;
localparam integer BZ_DESC_W = 62;

// Block context, packed: descriptor, block index, last-of-slot, erase,
// H^H plane, G buffer
localparam integer BZ_C_DESC_LSB = 0;
localparam integer BZ_C_BLK_LSB = 62;
localparam integer BZ_C_LAST_BIT = 66;
localparam integer BZ_C_ERASE_BIT = 67;
localparam integer BZ_C_PLANE_BIT = 68;
localparam integer BZ_C_GBUF_LSB = 69;
localparam integer BZ_BCTX_W = 71;

// LLR TUSER fields
localparam integer BZ_LLRU_BLK_LSB = 0;
localparam integer BZ_LLRU_TAG_LSB = 4;
localparam integer BZ_LLRU_ERASE_BIT = 8;

// Pass tag that travels with every sample of a pass
localparam integer BZ_PT_HDL_LSB = 0;
localparam integer BZ_PT_NCODE_LSB = 2;
localparam integer BZ_PT_FINAL_BIT = 4;
localparam integer BZ_PT_PASS1_BIT = 5;
localparam integer BZ_PT_ERASE_BIT = 6;
localparam integer BZ_PT_W = 7;

// Radio-unit frame header
localparam [1:0] BZ_RU_KIND_G = 2'd0;
localparam [1:0] BZ_RU_KIND_Z = 2'd1;
localparam integer BZ_RU_TAG_LSB = 4;
localparam integer BZ_RU_BLK_LSB = 8;
localparam integer BZ_RU_EXP_LSB = 16;
localparam integer BZ_RU_EXP_W = 5;

// Counters
localparam integer BZ_CNT_W = 16;
localparam integer BZ_SATCNT_W = 4;
localparam integer BZ_LATE_RESET = 4096;

// verilator lint_on UNUSEDPARAM
