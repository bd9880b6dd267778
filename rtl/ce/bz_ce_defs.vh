// Shared widths, formats and record fields of the channel estimator
// Included inside every estimator module body, after the port list.

// Every module takes a subset of these, so unused ones are expected
// verilator lint_off UNUSEDPARAM

// Array sizes
localparam integer CE_NANT = 64;
localparam integer CE_NUSR = 8;
localparam integer CE_NGRP = 8;
localparam integer CE_NLANE = 8;
localparam integer CE_NMAX = 256;
localparam integer CE_LOG2NMAX = 8;
localparam integer CE_NWIN = 4;
localparam integer CE_QDEPTH = 4;
localparam integer CE_STAT_DEPTH = 4;

// N codes
localparam [1:0] CE_N64 = 2'd0;
localparam [1:0] CE_N128 = 2'd1;
localparam [1:0] CE_N256 = 2'd2;

// Stream widths
localparam integer CE_AXIS_W = 256;
localparam integer CE_LANE_W = 32;
localparam integer CE_PIL_W = 16;
localparam integer CE_CHN_W = 12;
localparam integer CE_TAG_W = 4;
localparam integer CE_BLK_W = 4;
localparam integer CE_PIL_TUSER_W = 8;
localparam integer CE_CHN_TUSER_W = 4;

// Descriptor fields
localparam integer CE_Q_W = 9;
localparam integer CE_L_W = 6;
localparam integer CE_M_W = 3;
localparam integer CE_T_W = 8;
localparam integer CE_MASK_W = 8;
localparam integer CE_L_MAX = 48;
localparam integer CE_M_MAX = 5;

// Slot record: {erased, tag, ncode, mask, q, L, m, T}
localparam integer CE_REC_T_LSB = 0;
localparam integer CE_REC_M_LSB = 8;
localparam integer CE_REC_L_LSB = 11;
localparam integer CE_REC_Q_LSB = 17;
localparam integer CE_REC_MASK_LSB = 26;
localparam integer CE_REC_NCODE_LSB = 34;
localparam integer CE_REC_TAG_LSB = 36;
localparam integer CE_REC_ERASED_BIT = 40;
localparam integer CE_REC_W = 41;

// Zadoff-Chu table: conj(X) = C + j S, Q1.16, angle 2 pi i / 512
localparam integer CE_ZC_ADDR_W = 9;
localparam integer CE_ZC_W = 18;
localparam integer CE_ZC_FRAC = 16;

// Pilot products A and B, Q16.1
localparam integer CE_PIL_PROD_W = 18;
localparam integer CE_PIL_WORD_W = 36;
localparam integer CE_PIL_DEPTH = 2048;
localparam integer CE_PIL_ADDR_W = 11;

// Transform lanes, Q16.5, twiddles Q1.16
localparam integer CE_XF_W = 22;
localparam integer CE_XF_CPLX_W = 44;
localparam integer CE_XF_FRAC = 5;
localparam integer CE_TW_FRAC = 16;
localparam integer CE_IDX_W = 8;

// Taps, Q16.2, and their power in 2^-4 LSB^2
localparam integer CE_TAP_W = 19;
localparam integer CE_TAP_WORD_W = 38;
localparam integer CE_TAP_DEPTH = 3072;
localparam integer CE_TAP_ADDR_W = 12;
localparam integer CE_POW_W = 38;
localparam integer CE_NSUM_W = 52;
localparam integer CE_LEVEL_W = 47;

// Noise estimate, UQ14.2, and status entry {erased, tag, noise_var}
localparam integer CE_NV_W = 16;
localparam integer CE_NV_MAX = 65535;
localparam integer CE_STAT_W = 21;

// Estimates, Q11.0, and the output RAM at (k, g, u)
localparam integer CE_EST_W = 12;
localparam integer CE_EST_WORD_W = 24;
localparam integer CE_OUT_DEPTH = 16384;
localparam integer CE_OUT_ADDR_W = 14;
localparam integer CE_SAT_INC_W = 4;

// Counters
localparam integer CE_CNT_W = 16;

// verilator lint_on UNUSEDPARAM

// Transform lane latency, first input to first output, in cycles
// verilator lint_off UNUSEDPARAM
localparam integer CE_FFT_LAT_64 = 95;
localparam integer CE_FFT_LAT_128 = 159;
localparam integer CE_FFT_LAT_256 = 287;

// Rotation in a transform butterfly stage
localparam integer CE_FFT_ROT_NONE = 0;
localparam integer CE_FFT_ROT_IN_MJ = 1;
localparam integer CE_FFT_ROT_DIFF_PJ = 2;
// verilator lint_on UNUSEDPARAM
