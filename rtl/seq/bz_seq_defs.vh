// Sequencer constants of Bronzite-IBDFE

// Each sequencer module takes a subset of these, so unused ones are expected
// verilator lint_off UNUSEDPARAM

// Scalar operations, one per user
localparam [1:0] SEQ_OP_LU = 2'd0;
localparam [1:0] SEQ_OP_IG = 2'd1;
localparam [1:0] SEQ_OP_B = 2'd2;

// F18 constants
localparam [16:0] SEQ_SQRT2_M = 17'd92682;
localparam integer SEQ_SQRT2_E = -16;
localparam [16:0] SEQ_BCONST_M0 = 17'd65536;
localparam [16:0] SEQ_BCONST_M1 = 17'd104858;
localparam [16:0] SEQ_BCONST_M2 = 17'd99864;
localparam [16:0] SEQ_BCONST_M3 = 17'd98690;
localparam integer SEQ_BCONST_E0 = -13;
localparam integer SEQ_BCONST_E1 = -16;
localparam integer SEQ_BCONST_E2 = -18;
localparam integer SEQ_BCONST_E3 = -20;
localparam [16:0] SEQ_B_CLAMP_M = 17'd131071;

// Exponents of the normalized operands
localparam integer SEQ_Q_EXP = -16;
localparam integer SEQ_GM_EXP = -17;
localparam integer SEQ_D_EXP = -33;

// Subcarrier issue interval and IDFT input credit
localparam integer SEQ_ISSUE_GAP = 4;
localparam integer SEQ_CREDIT_W = 7;

// Buffer parts: a physical buffer splits into up to four parts at N < 256
localparam integer SEQ_NPART = 4;
localparam integer SEQ_PART_W = 2;
localparam integer SEQ_XB_BUF_W = 1;
localparam integer SEQ_SB_BUF_W = 2;
localparam integer SEQ_XB_ID_W = SEQ_XB_BUF_W + SEQ_PART_W;
localparam integer SEQ_SB_ID_W = SEQ_SB_BUF_W + SEQ_PART_W;

// verilator lint_on UNUSEDPARAM
