// APB register offsets and fields of Bronzite-IBDFE
// Included inside module bodies; the C header sw/bz_regs.h carries the same map.

// Every module takes a subset of these, so unused ones are expected
// verilator lint_off UNUSEDPARAM

localparam [11:0] BZ_R_ID = 12'h000;
localparam [11:0] BZ_R_BUILD = 12'h004;
localparam [11:0] BZ_R_DESC_SIZE = 12'h010;
localparam [11:0] BZ_R_DESC_ITER = 12'h014;
localparam [11:0] BZ_R_DESC_MOD = 12'h018;
localparam [11:0] BZ_R_DESC_NOISE = 12'h01C;
localparam [11:0] BZ_R_DESC_PUSH = 12'h020;
localparam [11:0] BZ_R_QUEUE = 12'h024;
localparam [11:0] BZ_R_LATE_TIMEOUT = 12'h028;
localparam [11:0] BZ_R_IRQ_STATUS = 12'h030;
localparam [11:0] BZ_R_IRQ_ENABLE = 12'h034;
localparam [11:0] BZ_R_ERR_DESC = 12'h040;
localparam [11:0] BZ_R_ERR_ANT = 12'h044;
localparam [11:0] BZ_R_ERR_CHAN = 12'h048;
localparam [11:0] BZ_R_SLOTS_DONE = 12'h04C;
localparam [11:0] BZ_R_RU_LATE0 = 12'h050;
localparam [11:0] BZ_R_RU_FRAME0 = 12'h060;
localparam [11:0] BZ_R_LLR_SAT0 = 12'h080;
localparam [11:0] BZ_R_PIVOT0 = 12'h0A0;
localparam [11:0] BZ_R_GAMMA0 = 12'h0C0;
localparam [11:0] BZ_R_RHO0 = 12'h0E0;
localparam [11:0] BZ_R_STATUS_TAG = 12'h100;

localparam [31:0] BZ_ID_VALUE = 32'h425A_0100;

// Interrupt status bits
localparam integer BZ_IRQ_SLOT_DONE = 0;
localparam integer BZ_IRQ_DESC_ERR = 1;
localparam integer BZ_IRQ_ANT_ERR = 2;
localparam integer BZ_IRQ_CHAN_ERR = 3;
localparam integer BZ_IRQ_RU_LATE = 4;
localparam integer BZ_IRQ_RU_FRAME = 5;
localparam integer BZ_IRQ_LLR_SAT = 6;
localparam integer BZ_IRQ_PIVOT = 7;
localparam integer BZ_IRQ_CNT_SAT = 8;
localparam integer BZ_IRQ_W = 9;

// verilator lint_on UNUSEDPARAM
