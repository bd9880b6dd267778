// Exact power check of one antenna a cycle: bm^2 acc[a] 2^z <= P[a],
// compared as Q = bm^2 acc against fl(P, z) for z >= 0 and P 2^-z for
// z < 0. The round's square and shift decode are held by the caller for
// the whole round.
module bz_pc_pow_check (
    clk,
    rst_n,
    chk_in_valid,
    chk_in_acc,
    chk_in_lim,
    chk_sq,
    chk_right,
    chk_rsh,
    chk_lsh,
    chk_all_pass,
    chk_out_valid,
    chk_fail
);

  `include "bz_pc_defs.vh"

  localparam integer SQ_W = 2 * PC_BM_W;
  localparam integer CHUNK_W = 17;
  localparam integer NSQ = 2;
  localparam integer NACC = 4;
  localparam integer PP_W = 2 * (CHUNK_W + 1);
  localparam integer DG_W = 2 * CHUNK_W + 1;
  localparam integer HALF_W = DG_W + CHUNK_W + 1;
  localparam integer Q_W = SQ_W + PC_ACC_W;
  localparam integer HI_W = Q_W - 2 * CHUNK_W;
  localparam integer RSH_W = 5;
  localparam integer LSH_W = 7;
  localparam integer RHS_W = PC_LIMIT_W + (1 << LSH_W) - 1;
  localparam integer CMP_W = 104;
  localparam integer PART_W = 26;
  localparam integer NPART = CMP_W / PART_W;
  localparam integer LAT = 8;
  localparam integer LIM_DELAY = 5;

  input wire clk;
  input wire rst_n;
  input wire chk_in_valid;
  input wire [PC_ACC_W-1:0] chk_in_acc;
  input wire [PC_LIMIT_W-1:0] chk_in_lim;
  input wire [SQ_W-1:0] chk_sq;
  input wire chk_right;
  input wire [RSH_W-1:0] chk_rsh;
  input wire [LSH_W-1:0] chk_lsh;
  input wire chk_all_pass;
  output wire chk_out_valid;
  output reg chk_fail;

  reg [LAT-1:0] chk_valid_q;
  reg [PC_LIMIT_W-1:0] chk_lim_q[0:LIM_DELAY-1];

  wire [NSQ*CHUNK_W-1:0] chk_sq_ext = {{(NSQ * CHUNK_W - SQ_W) {1'b0}}, chk_sq};
  wire [NACC*CHUNK_W-1:0] chk_acc_ext = {{(NACC * CHUNK_W - PC_ACC_W) {1'b0}}, chk_in_acc};
  wire [PP_W-1:0] chk_pp[0:NSQ*NACC-1];

  reg [DG_W-1:0] chk_dg_s3[0:4];
  reg [HALF_W-1:0] chk_lo_s4;
  reg [HALF_W-1:0] chk_mid_s4;
  // verilator lint_off UNUSEDSIGNAL
  // sq_1 acc_3 is below 2^20
  reg [DG_W-1:0] chk_d4_s4;
  // verilator lint_on UNUSEDSIGNAL
  reg [HALF_W-1:0] chk_lo_s5;
  reg [HI_W-1:0] chk_hi_s5;
  reg [Q_W-1:0] chk_q_s6;
  reg [CMP_W-1:0] chk_rhs_s6;
  reg [NPART-1:0] chk_gt_s7;
  reg [NPART-1:0] chk_eq_s7;
  reg chk_fail_any;

  // verilator lint_off UNUSEDSIGNAL
  // shifts past 87 are caught by chk_all_pass
  wire [RHS_W-1:0] chk_rhs_left;
  // verilator lint_on UNUSEDSIGNAL
  wire [PC_LIMIT_W-1:0] chk_rhs_right;
  wire [CMP_W-1:0] chk_q_ext;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q <= {LAT{1'b0}};
    end else begin
      chk_valid_q <= {chk_valid_q[LAT-2:0], chk_in_valid};
    end
  end

  assign chk_out_valid = chk_valid_q[LAT-1];

  always @(posedge clk) begin
    chk_lim_q[0] <= chk_in_lim;
    for (i = 1; i < LIM_DELAY; i = i + 1) begin
      chk_lim_q[i] <= chk_lim_q[i-1];
    end
  end

  // Partial products sq_i acc_j at index NACC i + j
  genvar s;
  genvar c;

  generate
    for (s = 0; s < NSQ; s = s + 1) begin : g_sq
      for (c = 0; c < NACC; c = c + 1) begin : g_acc
        wire signed [PP_W-1:0] pp;

        bz_mul #(
            .A_W(CHUNK_W + 1),
            .B_W(CHUNK_W + 1)
        ) u_pp (
            .clk  (clk),
            .mul_a({1'b0, chk_sq_ext[CHUNK_W*s+:CHUNK_W]}),
            .mul_b({1'b0, chk_acc_ext[CHUNK_W*c+:CHUNK_W]}),
            .mul_p(pp)
        );

        assign chk_pp[NACC*s+c] = pp;
      end
    end
  endgenerate

  // Diagonals of equal weight 2^(17 d)
  always @(posedge clk) begin
    chk_dg_s3[0] <= chk_pp[0][DG_W-1:0];
    chk_dg_s3[1] <= chk_pp[1][DG_W-1:0] + chk_pp[4][DG_W-1:0];
    chk_dg_s3[2] <= chk_pp[2][DG_W-1:0] + chk_pp[5][DG_W-1:0];
    chk_dg_s3[3] <= chk_pp[3][DG_W-1:0] + chk_pp[6][DG_W-1:0];
    chk_dg_s3[4] <= chk_pp[7][DG_W-1:0];
  end

  always @(posedge clk) begin
    chk_lo_s4  <= {{(CHUNK_W + 1) {1'b0}}, chk_dg_s3[0]} + {1'b0, chk_dg_s3[1], {CHUNK_W{1'b0}}};
    chk_mid_s4 <= {{(CHUNK_W + 1) {1'b0}}, chk_dg_s3[2]} + {1'b0, chk_dg_s3[3], {CHUNK_W{1'b0}}};
    chk_d4_s4  <= chk_dg_s3[4];
  end

  always @(posedge clk) begin
    chk_lo_s5 <= chk_lo_s4;
    chk_hi_s5 <= {{(HI_W - HALF_W) {1'b0}}, chk_mid_s4} + {chk_d4_s4[HI_W-2*CHUNK_W-1:0], {(2 * CHUNK_W) {1'b0}}};
  end

  always @(posedge clk) begin
    chk_q_s6 <= {{(Q_W - HALF_W) {1'b0}}, chk_lo_s5} + {chk_hi_s5, {(2 * CHUNK_W) {1'b0}}};
  end

  // Right-hand side, P 2^-z or fl(P, z)
  assign chk_rhs_left  = {{(RHS_W - PC_LIMIT_W) {1'b0}}, chk_lim_q[LIM_DELAY-1]} << chk_lsh;
  assign chk_rhs_right = chk_lim_q[LIM_DELAY-1] >> chk_rsh;

  always @(posedge clk) begin
    if (chk_right) begin
      chk_rhs_s6 <= {{(CMP_W - PC_LIMIT_W) {1'b0}}, chk_rhs_right};
    end else begin
      chk_rhs_s6 <= chk_rhs_left[CMP_W-1:0];
    end
  end

  // Q > rhs fails, in four parts
  assign chk_q_ext = {{(CMP_W - Q_W) {1'b0}}, chk_q_s6};

  always @(posedge clk) begin
    for (i = 0; i < NPART; i = i + 1) begin
      chk_gt_s7[i] <= chk_q_ext[PART_W*i+:PART_W] > chk_rhs_s6[PART_W*i+:PART_W];
      chk_eq_s7[i] <= chk_q_ext[PART_W*i+:PART_W] == chk_rhs_s6[PART_W*i+:PART_W];
    end
  end

  always @(*) begin
    chk_fail_any = 1'b0;
    for (i = 0; i < NPART; i = i + 1) begin
      if (chk_gt_s7[i]) begin
        chk_fail_any = 1'b1;
      end else if (!chk_eq_s7[i]) begin
        chk_fail_any = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    chk_fail <= chk_fail_any && !chk_all_pass;
  end

endmodule
