// Scalar arithmetic of one user. Gm and Gc come straight from the solver's
// sum, and one reciprocal takes IG, then B, and the loading Lu in any free
// cycle. The parent's op stages say which operation each stage holds, and
// the registers of a job hold between its stages because jobs of one kind
// are hundreds of cycles apart.
module bz_seq_scal_lane (
    clk,
    rst_n,
    ln_t_valid,
    ln_t_ncode,
    ln_t_sum,
    ln_t_q,
    ln_t_mod,
    ln_t_valid_s1,
    ln_rho_valid,
    ln_rho,
    ln_rho_valid_s1,
    ln_rho_valid_s2,
    ln_rho_valid_s3,
    ln_noise,
    ln_issue,
    ln_issue_kind,
    ln_rcp_valid_s1,
    ln_m0_valid,
    ln_m0_kind,
    ln_m1_valid,
    ln_m1_kind,
    ln_n128,
    ln_lu_valid_s7,
    ln_lu_valid_s8,
    ln_gm,
    ln_q,
    ln_ig,
    ln_b,
    ln_lu
);
  `include "bz_defs.vh"
  `include "bz_seq_defs.vh"

  localparam integer EXP_W = 10;
  localparam integer PROD_W = 2 * BZ_FM_W;
  localparam integer RND_W = BZ_TSUM_W - 5;
  localparam integer LU_SH_W = PROD_W + 8;
  localparam integer GM_KNEE_I = (1 << BZ_GAMMA_FRAC) - BZ_GAMMA_MIN;
  localparam [RND_W-1:0] GM_KNEE = GM_KNEE_I[RND_W-1:0];
  localparam signed [EXP_W-1:0] B_EMAX = BZ_B_EXP_MAX[EXP_W-1:0];
  localparam signed [EXP_W-1:0] LU_SH_MAX = LU_SH_W[EXP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ln_t_valid;
  input wire [1:0] ln_t_ncode;
  input wire [BZ_TSUM_W-1:0] ln_t_sum;
  input wire [BZ_FM_W-1:0] ln_t_q;
  input wire [1:0] ln_t_mod;
  input wire ln_t_valid_s1;
  input wire ln_rho_valid;
  input wire [BZ_RHO_W-1:0] ln_rho;
  input wire ln_rho_valid_s1;
  input wire ln_rho_valid_s2;
  input wire ln_rho_valid_s3;
  input wire [BZ_RHO_W-1:0] ln_noise;
  input wire ln_issue;
  input wire [1:0] ln_issue_kind;
  input wire ln_rcp_valid_s1;
  input wire ln_m0_valid;
  input wire [1:0] ln_m0_kind;
  input wire ln_m1_valid;
  input wire [1:0] ln_m1_kind;
  input wire ln_n128;
  input wire ln_lu_valid_s7;
  input wire ln_lu_valid_s8;
  output wire [BZ_GAMMA_W-1:0] ln_gm;
  output wire [BZ_FM_W-1:0] ln_q;
  output wire [BZ_F_W-1:0] ln_ig;
  output wire [BZ_F_W-1:0] ln_b;
  output wire [BZ_LU_W-1:0] ln_lu;

  // Gamma and Gc
  // verilator lint_off UNUSEDSIGNAL
  // The rounded sum of N values of t stays below 2^21, and only differences
  // below 2^17 are kept
  reg [RND_W-1:0] ln_t_rnd;
  reg [RND_W-1:0] ln_gm_diff;
  // verilator lint_on UNUSEDSIGNAL
  reg [BZ_GAMMA_W-1:0] ln_gm_d;
  reg [BZ_FM_W-1:0] ln_gc_d;
  reg [BZ_GAMMA_W-1:0] ln_gm_s1;
  reg [BZ_FM_W-1:0] ln_gc_s1;
  reg [BZ_FM_W-1:0] ln_q_s1;

  // Q * Gc and the normalized Gm
  reg [PROD_W-1:0] ln_qgc_s2;
  reg [BZ_FM_W-1:0] ln_gmn_m_q;
  reg signed [EXP_W-1:0] ln_gmn_e_q;
  wire [5:0] ln_gm_len;
  wire [5:0] ln_qgc_len;

  // Q from rho
  reg [BZ_RHO_W-1:0] ln_rho_s1;
  reg [2*BZ_RHO_W-1:0] ln_rhosq_s2;
  reg [BZ_FM_W-1:0] ln_q_s3;
  reg [BZ_FM_W-1:0] ln_luop_m_q;
  reg [BZ_FE_W-1:0] ln_luop_e_q;
  wire [BZ_FM_W-1:0] ln_rhosq_rnd;
  wire [5:0] ln_q_len;
  // verilator lint_off UNUSEDSIGNAL
  // Exponents of reciprocal operands lie within 8 bits
  wire signed [EXP_W-1:0] ln_gmn_e;
  wire signed [EXP_W-1:0] ln_qgcn_e;
  wire signed [EXP_W-1:0] ln_qn_e;
  // verilator lint_on UNUSEDSIGNAL

  // Reciprocal
  reg [BZ_FM_W-1:0] ln_rcp_m_s0;
  reg [BZ_FE_W-1:0] ln_rcp_e_s0;
  // verilator lint_off UNUSEDSIGNAL
  // The parent's op stages carry the valid
  wire ln_rcp_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [BZ_FM_W-1:0] ln_rcp_m;
  wire [BZ_FE_W-1:0] ln_rcp_e;
  wire signed [EXP_W-1:0] ln_rcp_e_ext;

  // Product behind the reciprocal
  reg [BZ_FM_W-1:0] ln_mul_a_s6;
  reg [PROD_W-1:0] ln_p1_s7;
  reg signed [EXP_W-1:0] ln_pe1_s7;
  reg [BZ_FM_W-1:0] ln_r_m_s7;
  reg [BZ_FE_W-1:0] ln_r_e_s7;
  reg signed [EXP_W-1:0] ln_lush_s7;

  // IG and B
  wire [BZ_FM_W-1:0] ln_pn_m;
  wire signed [EXP_W-1:0] ln_pn_e;
  reg [BZ_FM_W-1:0] ln_bc_m;
  reg signed [EXP_W-1:0] ln_bc_e;
  reg [BZ_FM_W-1:0] ln_bc_m_q;
  reg signed [EXP_W-1:0] ln_bc_e_q;
  wire [PROD_W-1:0] ln_p2;
  wire [BZ_FM_W-1:0] ln_b_m;
  wire signed [EXP_W-1:0] ln_b_e0;
  wire signed [EXP_W-1:0] ln_b_e;

  // Lu
  reg [LU_SH_W-1:0] ln_y_s8;
  reg ln_sat_s8;
  reg [LU_SH_W-1:0] ln_y_s9;
  reg ln_sat_s9;

  function [5:0] bitlen34;
    input [PROD_W-1:0] x;
    integer i;
    begin
      bitlen34 = 6'd0;
      for (i = 0; i < PROD_W; i = i + 1) begin
        if (x[i]) begin
          bitlen34 = i[5:0] + 6'd1;
        end
      end
    end
  endfunction

  // Normalize shift: bit length 17 moves nothing
  function [BZ_FM_W-1:0] norm_m;
    input [PROD_W-1:0] x;
    input [5:0] len;
    // verilator lint_off UNUSEDSIGNAL
    // The normalized mantissa is the low 17 bits of the shifted operand
    reg [PROD_W-1:0] shifted;
    // verilator lint_on UNUSEDSIGNAL
    begin
      if (len > 6'd17) begin
        shifted = x >> (len - 6'd17);
      end else begin
        shifted = x << (6'd17 - len);
      end
      norm_m = shifted[BZ_FM_W-1:0];
    end
  endfunction

  // Gm = max(128, 2^17 - rnd(T, n)) and Gc = max(1, 2^17 - Gm), both from
  // the rounded sum so that Q * Gc can start one cycle later
  always @(*) begin
    ln_t_rnd   = {{(RND_W - BZ_TSUM_W + 6) {1'b0}}, ln_t_sum[BZ_TSUM_W-1:6]};
    ln_t_rnd   = (ln_t_rnd >> ln_t_ncode) + {{(RND_W - 1) {1'b0}}, ln_t_sum[5+ln_t_ncode]};
    ln_gm_diff = (1 << BZ_GAMMA_FRAC) - ln_t_rnd;
    if (ln_t_rnd >= GM_KNEE) begin
      ln_gm_d = BZ_GAMMA_MIN[BZ_GAMMA_W-1:0];
      ln_gc_d = GM_KNEE[BZ_FM_W-1:0];
    end else if (ln_t_rnd == {RND_W{1'b0}}) begin
      ln_gm_d = ln_gm_diff[BZ_GAMMA_W-1:0];
      ln_gc_d = {{(BZ_FM_W - 1) {1'b0}}, 1'b1};
    end else begin
      ln_gm_d = ln_gm_diff[BZ_GAMMA_W-1:0];
      ln_gc_d = ln_t_rnd[BZ_FM_W-1:0];
    end
  end

  // BCONST of the user's modulation, taken with the sums
  always @(*) begin
    case (ln_t_mod)
      BZ_MOD_QPSK: begin
        ln_bc_m = SEQ_BCONST_M0;
        ln_bc_e = SEQ_BCONST_E0[EXP_W-1:0];
      end
      BZ_MOD_16Q: begin
        ln_bc_m = SEQ_BCONST_M1;
        ln_bc_e = SEQ_BCONST_E1[EXP_W-1:0];
      end
      BZ_MOD_64Q: begin
        ln_bc_m = SEQ_BCONST_M2;
        ln_bc_e = SEQ_BCONST_E2[EXP_W-1:0];
      end
      default: begin
        ln_bc_m = SEQ_BCONST_M3;
        ln_bc_e = SEQ_BCONST_E3[EXP_W-1:0];
      end
    endcase
  end

  always @(posedge clk) begin
    if (ln_t_valid) begin
      ln_gm_s1  <= ln_gm_d;
      ln_gc_s1  <= ln_gc_d;
      ln_q_s1   <= ln_t_q;
      ln_bc_m_q <= ln_bc_m;
      ln_bc_e_q <= ln_bc_e;
    end
  end

  // Q * Gc, and Gm normalized for IG and for the first product of B
  assign ln_gm_len = bitlen34({{(PROD_W - BZ_GAMMA_W) {1'b0}}, ln_gm_s1});
  assign ln_gmn_e  = SEQ_GM_EXP[EXP_W-1:0] + $signed({4'd0, ln_gm_len}) - 10'sd17;

  always @(posedge clk) begin
    if (ln_t_valid_s1) begin
      ln_qgc_s2  <= ln_q_s1 * ln_gc_s1;
      ln_gmn_m_q <= norm_m({{(PROD_W - BZ_GAMMA_W) {1'b0}}, ln_gm_s1}, ln_gm_len);
      ln_gmn_e_q <= ln_gmn_e;
    end
  end

  assign ln_qgc_len = bitlen34(ln_qgc_s2);
  assign ln_qgcn_e = SEQ_D_EXP[EXP_W-1:0] + $signed({4'd0, ln_qgc_len}) - 10'sd17;

  // Q = 2^16 - rnd(rho^2, 16), normalized for Lu
  assign ln_rhosq_rnd = {1'b0, ln_rhosq_s2[2*BZ_RHO_W-1:BZ_RHO_W]} +
      {16'd0, ln_rhosq_s2[BZ_RHO_W-1]};
  assign ln_q_len = bitlen34({{(PROD_W - BZ_FM_W) {1'b0}}, ln_q_s3});
  assign ln_qn_e = SEQ_Q_EXP[EXP_W-1:0] + $signed({4'd0, ln_q_len}) - 10'sd17;

  always @(posedge clk) begin
    if (ln_rho_valid) begin
      ln_rho_s1 <= ln_rho;
    end
    if (ln_rho_valid_s1) begin
      ln_rhosq_s2 <= ln_rho_s1 * ln_rho_s1;
    end
    if (ln_rho_valid_s2) begin
      ln_q_s3 <= 17'h10000 - ln_rhosq_rnd;
    end
    if (ln_rho_valid_s3) begin
      ln_luop_m_q <= norm_m({{(PROD_W - BZ_FM_W) {1'b0}}, ln_q_s3}, ln_q_len);
      ln_luop_e_q <= ln_qn_e[BZ_FE_W-1:0];
    end
  end

  assign ln_gm = ln_gm_s1;
  assign ln_q  = ln_q_s3;

  // Reciprocal operand, one operation per cycle
  always @(posedge clk) begin
    if (ln_issue) begin
      case (ln_issue_kind)
        SEQ_OP_IG: begin
          ln_rcp_m_s0 <= norm_m({{(PROD_W - BZ_GAMMA_W) {1'b0}}, ln_gm_s1}, ln_gm_len);
          ln_rcp_e_s0 <= ln_gmn_e[BZ_FE_W-1:0];
        end
        SEQ_OP_B: begin
          ln_rcp_m_s0 <= norm_m(ln_qgc_s2, ln_qgc_len);
          ln_rcp_e_s0 <= ln_qgcn_e[BZ_FE_W-1:0];
        end
        default: begin
          ln_rcp_m_s0 <= ln_luop_m_q;
          ln_rcp_e_s0 <= ln_luop_e_q;
        end
      endcase
    end
  end

  bz_recip u_recip (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcp_in_valid (ln_rcp_valid_s1),
      .rcp_in_m     (ln_rcp_m_s0),
      .rcp_in_e     (ln_rcp_e_s0),
      .rcp_out_valid(ln_rcp_valid),
      .rcp_out_m    (ln_rcp_m),
      .rcp_out_e    (ln_rcp_e)
  );

  assign ln_rcp_e_ext = {{(EXP_W - BZ_FE_W) {ln_rcp_e[BZ_FE_W-1]}}, ln_rcp_e};

  // Second factor: sqrt 2 for IG, Gm for B, noise_var for Lu. It is chosen
  // a stage early, so the product starts from a register.
  always @(posedge clk) begin
    if (ln_m0_valid) begin
      case (ln_m0_kind)
        SEQ_OP_IG: ln_mul_a_s6 <= SEQ_SQRT2_M;
        SEQ_OP_B:  ln_mul_a_s6 <= ln_gmn_m_q;
        default:   ln_mul_a_s6 <= {1'b0, ln_noise};
      endcase
    end
  end

  always @(posedge clk) begin
    if (ln_m1_valid) begin
      ln_p1_s7   <= ln_mul_a_s6 * ln_rcp_m;
      ln_r_m_s7  <= ln_rcp_m;
      ln_r_e_s7  <= ln_rcp_e;
      ln_lush_s7 <= 10'sd7 - ln_rcp_e_ext;
      case (ln_m1_kind)
        SEQ_OP_IG: ln_pe1_s7 <= ln_rcp_e_ext + SEQ_SQRT2_E[EXP_W-1:0];
        SEQ_OP_B:  ln_pe1_s7 <= ln_rcp_e_ext + ln_gmn_e_q;
        default:   ln_pe1_s7 <= ln_rcp_e_ext;
      endcase
    end
  end

  // fmul of the first product
  assign ln_pn_m = ln_p1_s7[PROD_W-1] ? ln_p1_s7[PROD_W-1:PROD_W-BZ_FM_W] :
                                        ln_p1_s7[PROD_W-2:PROD_W-BZ_FM_W-1];
  assign ln_pn_e = ln_pe1_s7 + (ln_p1_s7[PROD_W-1] ? 10'sd17 : 10'sd16);

  // IG, times sqrt 2 at N = 128
  assign ln_ig = ln_n128 ? {ln_pn_e[BZ_FE_W-1:0], ln_pn_m} : {ln_r_e_s7, ln_r_m_s7};

  // B = fmul(fmul(Gm, recip(D)), BCONST), saturated at 131071 * 2^-3. The
  // second product and its normalization share the write stage.
  assign ln_p2 = ln_pn_m * ln_bc_m_q;
  assign ln_b_m  = ln_p2[PROD_W-1] ? ln_p2[PROD_W-1:PROD_W-BZ_FM_W] : ln_p2[PROD_W-2:PROD_W-BZ_FM_W-1];
  assign ln_b_e0 = ln_pn_e + ln_bc_e_q;
  assign ln_b_e = ln_b_e0 + (ln_p2[PROD_W-1] ? 10'sd17 : 10'sd16);
  assign ln_b    = (ln_b_e > B_EMAX) ? {BZ_B_EXP_MAX[BZ_FE_W-1:0], SEQ_B_CLAMP_M} :
                                       {ln_b_e[BZ_FE_W-1:0], ln_b_m};

  // Lu = usat(rnd(noise_var * m, -e), 24) is formed as ((P * 2^(1-e)) + 1) / 2
  always @(posedge clk) begin
    if (ln_lu_valid_s7) begin
      ln_sat_s8 <= (ln_lush_s7 < 0);
      if (ln_lush_s7 < 0 || ln_lush_s7 > LU_SH_MAX) begin
        ln_y_s8 <= {LU_SH_W{1'b0}};
      end else begin
        ln_y_s8 <= {ln_p1_s7, 8'd0} >> ln_lush_s7;
      end
    end
    if (ln_lu_valid_s8) begin
      ln_y_s9   <= (ln_y_s8 + {{(LU_SH_W - 1) {1'b0}}, 1'b1}) >> 1;
      ln_sat_s9 <= ln_sat_s8;
    end
  end

  assign ln_lu = (ln_sat_s9 || ln_y_s9 >= (1 << BZ_LU_W)) ? {BZ_LU_W{1'b1}} : ln_y_s9[BZ_LU_W-1:0];

endmodule
