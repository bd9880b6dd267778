// Register fields and counter indices of the control unit

// Some files take only part of these
// verilator lint_off UNUSEDPARAM

// APB port widths
localparam integer CTRL_APB_ADDR_W = 12;
localparam integer CTRL_APB_DATA_W = 32;
localparam integer CTRL_APB_STRB_W = 4;
localparam integer CTRL_APB_PROT_W = 3;

// Queue ring index and descriptor record without its tag
localparam integer CTRL_QIDX_W = 2;
localparam integer CTRL_REC_W = BZ_DESC_W - BZ_TAG_W;

// DESC_SIZE and DESC_ITER fields
localparam integer CTRL_SIZE_NCODE_LSB = 0;
localparam integer CTRL_SIZE_CP_LSB = 8;
localparam integer CTRL_ITER_PASS_LSB = 0;
localparam integer CTRL_ITER_NBLK_LSB = 8;
localparam integer CTRL_ITER_MASK_LSB = 16;
localparam integer CTRL_MOD_W = 16;
localparam integer CTRL_NOISE_W = 16;
localparam integer CTRL_LATE_W = 16;
localparam integer CTRL_GBUF_W = 2;
localparam integer CTRL_NCODE_W = 2;

// QUEUE fields
localparam integer CTRL_QUEUE_LEVEL_LSB = 0;
localparam integer CTRL_QUEUE_LEVEL_W = 3;
localparam integer CTRL_USER_W = 3;
localparam integer CTRL_QUEUE_NEXT_LSB = 4;
localparam integer CTRL_QUEUE_OLDEST_LSB = 8;
localparam integer CTRL_QUEUE_FULL_BIT = 16;

// STATUS_TAG fields
localparam integer CTRL_STAT_BLK_LSB = 0;
localparam integer CTRL_STAT_TAG_LSB = 4;
localparam integer CTRL_STAT_VALID_BIT = 8;
localparam integer CTRL_STAT_COUNT_LSB = 16;
localparam integer CTRL_STAT_COUNT_W = 16;

// Counter bank, in register order
localparam integer CTRL_CNT_ERR_DESC = 0;
localparam integer CTRL_CNT_ERR_ANT = 1;
localparam integer CTRL_CNT_ERR_CHAN = 2;
localparam integer CTRL_CNT_SLOTS_DONE = 3;
localparam integer CTRL_CNT_RU_LATE = 4;
localparam integer CTRL_CNT_RU_FRAME = 8;
localparam integer CTRL_CNT_LLR_SAT = 12;
localparam integer CTRL_CNT_PIVOT = 20;
localparam integer CTRL_NCNT = 28;
localparam integer CTRL_CNT_IDX_W = 5;

// verilator lint_on UNUSEDPARAM
