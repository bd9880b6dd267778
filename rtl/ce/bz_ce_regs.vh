// APB register offsets and fields of the channel estimator
// Included inside module bodies; the C header sw/bz_ce_regs.h carries the same map.

// verilator lint_off UNUSEDPARAM

localparam [11:0] CE_R_ID = 12'h000;
localparam [11:0] CE_R_DESC_SIZE = 12'h010;
localparam [11:0] CE_R_DESC_ROOT = 12'h014;
localparam [11:0] CE_R_DESC_WIN = 12'h018;
localparam [11:0] CE_R_DESC_PUSH = 12'h020;
localparam [11:0] CE_R_QUEUE = 12'h024;
localparam [11:0] CE_R_STATUS = 12'h030;
localparam [11:0] CE_R_STATUS_POP = 12'h034;
localparam [11:0] CE_R_IRQ_STATUS = 12'h040;
localparam [11:0] CE_R_IRQ_ENABLE = 12'h044;
localparam [11:0] CE_R_ERR_DESC = 12'h050;
localparam [11:0] CE_R_ERR_PIL = 12'h054;
localparam [11:0] CE_R_SLOTS_DONE = 12'h058;
localparam [11:0] CE_R_EST_SAT0 = 12'h060;

localparam [31:0] CE_ID_VALUE = 32'h4345_0100;

// Interrupt bits
localparam integer CE_IRQ_STATUS = 0;
localparam integer CE_IRQ_DESC_ERR = 1;
localparam integer CE_IRQ_PIL_ERR = 2;
localparam integer CE_IRQ_EST_SAT = 3;
localparam integer CE_IRQ_SLOT_DONE = 4;
localparam integer CE_IRQ_CNT_SAT = 5;
localparam integer CE_IRQ_W = 6;

// verilator lint_on UNUSEDPARAM

// Register fields
// verilator lint_off UNUSEDPARAM

localparam integer CE_APB_ADDR_W = 12;
localparam integer CE_APB_DATA_W = 32;
localparam integer CE_APB_STRB_W = 4;
localparam integer CE_APB_PROT_W = 3;

localparam integer CE_F_SIZE_NCODE_LSB = 0;
localparam integer CE_F_SIZE_MASK_LSB = 16;
localparam integer CE_F_ROOT_Q_LSB = 0;
localparam integer CE_F_WIN_L_LSB = 0;
localparam integer CE_F_WIN_M_LSB = 8;
localparam integer CE_F_WIN_T_LSB = 16;
localparam integer CE_F_QUEUE_LEVEL_LSB = 0;
localparam integer CE_F_QUEUE_TAG_LSB = 4;
localparam integer CE_F_QUEUE_FULL_BIT = 16;
localparam integer CE_F_STAT_NV_LSB = 0;
localparam integer CE_F_STAT_TAG_LSB = 16;
localparam integer CE_F_STAT_ERASED_BIT = 20;
localparam integer CE_F_STAT_LEVEL_LSB = 24;
localparam integer CE_F_STAT_VALID_BIT = 31;
localparam integer CE_F_LEVEL_W = 3;

// verilator lint_on UNUSEDPARAM
