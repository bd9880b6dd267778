// Ingress and matched filter local widths and state encodings

// verilator lint_off UNUSEDPARAM

// Ingress buffer. The turnaround of the ingress cursor at a slot switch
// fills at most 14 entries at full rate. A beat is stored in two halves.
localparam integer MF_BEAT_W = BZ_AXIS_W + BZ_ANT_TUSER_W + 1;
localparam integer MF_FIFO_DEPTH = 16;
localparam integer MF_FIFO_HI_W = BZ_AXIS_W / 2;
localparam integer MF_FIFO_LO_DATA_W = BZ_AXIS_W - MF_FIFO_HI_W;
localparam integer MF_FIFO_AW = 4;
localparam integer MF_CNT_W = 11;
localparam integer MF_LAST_N64 = 64 * BZ_NGRP - 1;
localparam integer MF_LAST_N128 = 128 * BZ_NGRP - 1;
localparam integer MF_LAST_N256 = 256 * BZ_NGRP - 1;
localparam integer MF_K_W = 8;
localparam integer MF_ZBUF_W = 2;
localparam integer MF_GBUF_W = 2;

// Block contexts waiting for the sequencer
localparam integer MF_CTXQ_W = BZ_BCTX_W + MF_ZBUF_W;
localparam integer MF_CTXQ_DEPTH = 4;
localparam integer MF_CTXQ_AW = 2;

localparam [1:0] MF_ST_SLOT = 2'd0;
localparam [1:0] MF_ST_FIRST = 2'd1;
localparam [1:0] MF_ST_BODY = 2'd2;
localparam [1:0] MF_ST_CLOSE = 2'd3;

// Matched-filter widths
localparam integer MF_PROD_W = BZ_CHN_W + BZ_ANT_W;
localparam integer MF_PART_W = MF_PROD_W + 2;
localparam integer MF_SUM_W = MF_PROD_W + 4;
localparam integer MF_SH_W = BZ_ZACC_W + 2;

// verilator lint_on UNUSEDPARAM
