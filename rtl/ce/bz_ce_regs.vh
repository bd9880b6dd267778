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
