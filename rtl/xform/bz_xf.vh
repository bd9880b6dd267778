// Transform engine constants

// Formats are fixed by the transform arithmetic, so not every module uses all
// verilator lint_off UNUSEDPARAM

// Butterfly datapath, two lanes of complex samples
localparam integer XF_W = 20;
localparam integer XF_CPLX_W = 2 * XF_W;
localparam integer XF_WORD_W = 4 * XF_W;
localparam integer XF_SAMPLE_W = 2 * BZ_CPLX_W;

// Sample position in a frame, 4n + c
localparam integer XF_POS_W = 10;
localparam integer XF_LOG2D_W = 3;
localparam integer XF_TW_ADDR_W = 8;
localparam integer XF_PROD_W = 2 * BZ_MANT_W;

// Rotation of a butterfly stage
localparam integer XF_ROT_NONE = 0;
localparam integer XF_ROT_IN_MJ = 1;
localparam integer XF_ROT_DIFF_PJ = 2;

// Post-butterfly modes
localparam [1:0] XF_POST_BYPASS = 2'd0;
localparam [1:0] XF_POST_SCALE = 2'd1;
localparam [1:0] XF_POST_SCALE_TW = 2'd2;

// Frames in flight between IDFT input and DFT write-back
localparam integer XF_PEND_W = 4;

// Spacing of frames across a change of N, in enabled cycles
localparam integer XF_GAP_W = 11;
localparam integer XF_SETTLE_W = 4;

// verilator lint_on UNUSEDPARAM
