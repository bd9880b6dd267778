// Channel loader and Gram engine local widths and state encodings

// verilator lint_off UNUSEDPARAM

// Loader
localparam integer CHAN_GBUF_W = 2;
localparam [CHAN_GBUF_W-1:0] CHAN_GBUF_LAST = 2'd2;
localparam integer CHAN_K_W = 8;
localparam integer CHAN_CNT_W = 14;
localparam integer CHAN_LAST_N64 = 64 * BZ_NANT - 1;
localparam integer CHAN_LAST_N128 = 128 * BZ_NANT - 1;
localparam integer CHAN_LAST_N256 = 256 * BZ_NANT - 1;
localparam integer CHAN_BEAT_W = BZ_AXIS_W + BZ_CHN_TUSER_W + 1;
localparam integer CHAN_FIFO_DEPTH = 2;
localparam integer CHAN_FIFO_AW = 1;
localparam integer CHAN_PEND_W = 3;

localparam [2:0] CHAN_LD_IDLE = 3'd0;
localparam [2:0] CHAN_LD_OPEN = 3'd1;
localparam [2:0] CHAN_LD_LOAD = 3'd2;
localparam [2:0] CHAN_LD_SKIP = 3'd3;
localparam [2:0] CHAN_LD_FLUSH = 3'd4;
localparam [2:0] CHAN_LD_DRAIN = 3'd5;

// Gram engine widths
localparam integer CHAN_PROD_W = 2 * BZ_CHN_W;
localparam integer CHAN_PSUM_W = CHAN_PROD_W + 1;
localparam integer CHAN_GD_BUS_W = BZ_NUSR * BZ_GACC_W;
localparam integer CHAN_GO_BUS_W = BZ_NOFF * 2 * BZ_GACC_W;

// Normalization and G storage
localparam integer CHAN_SH_W = BZ_GACC_W + 2;
localparam integer CHAN_NVAL = BZ_NUSR + 2 * BZ_NOFF;
localparam integer CHAN_G_SLICE_W = 256;
localparam integer CHAN_G_NSLICE = 5;
localparam integer CHAN_G_DEPTH = 256;
localparam [BZ_GEXP_W-1:0] CHAN_EXP_MAX = 4'd15;

// verilator lint_on UNUSEDPARAM
