// APB register offsets and fields of the downlink precoder
// Included inside module bodies; the C header sw/bz_pc_regs.h carries the same map.

// verilator lint_off UNUSEDPARAM

localparam [11:0] PC_R_ID = 12'h000;
localparam [11:0] PC_R_DESC_SIZE = 12'h010;
localparam [11:0] PC_R_DESC_ALPHA = 12'h014;
localparam [11:0] PC_R_DESC_PUSH = 12'h020;
localparam [11:0] PC_R_QUEUE = 12'h024;
localparam [11:0] PC_R_STATUS = 12'h030;
localparam [11:0] PC_R_STATUS_BETA = 12'h034;
localparam [11:0] PC_R_STATUS_POP = 12'h038;
localparam [11:0] PC_R_IRQ_STATUS = 12'h040;
localparam [11:0] PC_R_IRQ_ENABLE = 12'h044;
localparam [11:0] PC_R_ERR_DESC = 12'h050;
localparam [11:0] PC_R_ERR_CHN = 12'h054;
localparam [11:0] PC_R_ERR_SYM = 12'h058;
localparam [11:0] PC_R_BLK_SKIP = 12'h05C;
localparam [11:0] PC_R_STATUS_OVF = 12'h060;
localparam [11:0] PC_R_CLAMP = 12'h064;
localparam [11:0] PC_R_OUT_SAT = 12'h068;
localparam [11:0] PC_R_BLOCKS_DONE = 12'h06C;
localparam [11:0] PC_R_LIMIT_COMMIT = 12'h070;
localparam [11:0] PC_R_LIMIT_STATE = 12'h074;
localparam [11:0] PC_R_LIMIT0 = 12'h100;
localparam [11:0] PC_R_LIMIT_CUR0 = 12'h200;

localparam [31:0] PC_ID_VALUE = 32'h5043_0100;

// Interrupt bits
localparam integer PC_IRQ_STATUS = 0;
localparam integer PC_IRQ_DESC_ERR = 1;
localparam integer PC_IRQ_CHN_ERR = 2;
localparam integer PC_IRQ_SYM_ERR = 3;
localparam integer PC_IRQ_STATUS_OVF = 4;
localparam integer PC_IRQ_CLAMP = 5;
localparam integer PC_IRQ_OUT_SAT = 6;
localparam integer PC_IRQ_CNT_SAT = 7;
localparam integer PC_IRQ_W = 8;

// Counters, in register order from ERR_DESC
localparam integer PC_CNT_ERR_DESC = 0;
localparam integer PC_CNT_ERR_CHN = 1;
localparam integer PC_CNT_ERR_SYM = 2;
localparam integer PC_CNT_BLK_SKIP = 3;
localparam integer PC_CNT_STATUS_OVF = 4;
localparam integer PC_CNT_CLAMP = 5;
localparam integer PC_CNT_OUT_SAT = 6;
localparam integer PC_CNT_BLOCKS_DONE = 7;
localparam integer PC_NCNT = 8;
localparam integer PC_CNT_W = 16;
localparam integer PC_CNT_AMOUNT_W = 5;

// Register fields
localparam integer PC_APB_ADDR_W = 12;
localparam integer PC_APB_DATA_W = 32;
localparam integer PC_APB_STRB_W = 4;
localparam integer PC_APB_PROT_W = 3;

localparam integer PC_F_SIZE_NCODE_LSB = 0;
localparam integer PC_F_SIZE_BLOCKS_LSB = 8;
localparam integer PC_F_SIZE_MASK_LSB = 16;
localparam integer PC_F_ALPHA_LSB = 0;
localparam integer PC_F_QUEUE_LEVEL_LSB = 0;
localparam integer PC_F_QUEUE_TAG_LSB = 4;
localparam integer PC_F_QUEUE_FULL_BIT = 16;
localparam integer PC_F_STAT_ANT_LSB = 0;
localparam integer PC_F_STAT_TAG_LSB = 8;
localparam integer PC_F_STAT_ERASED_BIT = 12;
localparam integer PC_F_STAT_LEVEL_LSB = 16;
localparam integer PC_F_STAT_VALID_BIT = 31;
localparam integer PC_F_BETA_BM_LSB = 0;
localparam integer PC_F_BETA_BE_LSB = 16;
localparam integer PC_F_LIMIT_HELD_BIT = 0;
localparam integer PC_F_LEVEL_W = 3;

// verilator lint_on UNUSEDPARAM
