// Demapper constants: QAM scale factors, pipeline depth and LLR FIFO sizes

/* verilator lint_off UNUSEDPARAM */  // every demapper module takes a subset

// sqrt(Es) in UQ4.13, per modulation code
localparam [16:0] DM_SQES_QPSK = 17'd11585;
localparam [16:0] DM_SQES_16Q = 17'd25905;
localparam [16:0] DM_SQES_64Q = 17'd53090;
localparam [16:0] DM_SQES_256Q = 17'd106807;

// yg of an xt saturated high and low, sat(rnd(xt * SQES, 16), 18) at
// xt = 2^17 - 1 and -2^17
localparam [17:0] DM_YG_HI_QPSK = 18'd23170;
localparam [17:0] DM_YG_LO_QPSK = -18'sd23170;
localparam [17:0] DM_YG_HI_16Q = 18'd51810;
localparam [17:0] DM_YG_LO_16Q = -18'sd51810;
localparam [17:0] DM_YG_HI_64Q = 18'd106179;
localparam [17:0] DM_YG_LO_64Q = -18'sd106180;
localparam [17:0] DM_YG_HI_256Q = 18'd131071;
localparam [17:0] DM_YG_LO_256Q = -18'sd131072;

// 2^17 / sqrt(Es), and 2^17 / sqrt(2 Es) for the DFT input at N = 128
localparam [16:0] DM_ISQES_QPSK = 17'd92682;
localparam [16:0] DM_ISQES_16Q = 17'd41449;
localparam [16:0] DM_ISQES_64Q = 17'd20225;
localparam [16:0] DM_ISQES_256Q = 17'd10053;
localparam [16:0] DM_ISQES128_QPSK = 17'd65536;
localparam [16:0] DM_ISQES128_16Q = 17'd29309;
localparam [16:0] DM_ISQES128_64Q = 17'd14301;
localparam [16:0] DM_ISQES128_256Q = 17'd7109;

// 2^17 / Es for the reliability
localparam [16:0] DM_RHOK_QPSK = 17'd65536;
localparam [16:0] DM_RHOK_16Q = 17'd13107;
localparam [16:0] DM_RHOK_64Q = 17'd3121;
localparam [16:0] DM_RHOK_256Q = 17'd771;

// Datapath widths
localparam integer DM_SHIFT_W = 10;
localparam integer DM_PROD_W = 36;
localparam integer DM_T_W = 22;
localparam integer DM_SOFT_W = 17;
localparam integer DM_VMEAN_W = 17;
localparam integer DM_XH_W = 5;
localparam integer DM_XMH_W = 22;
localparam integer DM_TERM_W = 23;
localparam integer DM_NSAT_W = 3;
localparam integer DM_MB_MAX = 4;
localparam integer DM_LLRV_W = 2 * DM_MB_MAX * BZ_LLR_W;
localparam integer DM_CNT_W = 3;
localparam integer DM_RES_W = 48;

// Soft-mean constants, 2^j * 4096 in Q5.12
localparam [16:0] DM_VM_ONE = 17'd4096;
localparam [16:0] DM_VM_TWO = 17'd8192;
localparam [16:0] DM_VM_FOUR = 17'd16384;
localparam [16:0] DM_VM_EIGHT = 17'd32768;

// Pipeline: stage 1 is the input register, dm_d and the sbar write-back
// leave from stage DM_NSTAGE, LLRs are packed from stage DM_S_LLR
localparam integer DM_NSTAGE = 20;
localparam integer DM_S_SB = 3;
localparam integer DM_S_B = 5;
localparam integer DM_S_ERASE = 11;
localparam integer DM_S_LLR = 12;
localparam integer DM_S_ZERO = 19;
localparam integer DM_S_NCODE = 17;

// LLR beat {tlast, tuser, tid, tdata} and the FIFO of four-beat words
localparam integer DM_BEAT_W = 1 + BZ_LLR_TUSER_W + BZ_LLR_TID_W + BZ_LLR_DATA_W;
localparam integer DM_BEATS_PER_WORD = 4;
localparam integer DM_WORD_W = DM_BEATS_PER_WORD * DM_BEAT_W;
localparam integer DM_FIFO_MAIN_WORDS = 256;
localparam integer DM_FIFO_MAIN_ADDR_W = 8;
localparam integer DM_FIFO_EXTRA_WORDS = 64;
localparam integer DM_FIFO_EXTRA_ADDR_W = 6;
localparam integer DM_FIFO_WORDS = DM_FIFO_MAIN_WORDS + DM_FIFO_EXTRA_WORDS;
localparam integer DM_FIFO_ADDR_W = 9;
localparam integer DM_FIFO_CAP = DM_FIFO_WORDS * DM_BEATS_PER_WORD;
localparam integer DM_RSV_W = 12;

/* verilator lint_on UNUSEDPARAM */
