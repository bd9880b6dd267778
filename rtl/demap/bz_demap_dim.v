// One real dimension (I or Q) of a demapper lane. The sample is debiased by IG
// and the stored soft symbol, scaled to the PAM grid and turned into max-log
// LLRs. The soft bits of those LLRs give the nested soft mean, and from it the
// sbar write-back, the DFT input and the product with the hard decision that
// rho needs. Every stage advances on dim_en, so a frozen pass resumes in place.
// Stage 1 can also keep its sample while the later stages run on, and then
// reloads IG and the modulation, so a frame can wait there for its scalars.
module bz_demap_dim (
    clk,
    rst_n,
    dim_en,
    dim_hold_s1,
    dim_y_s0,
    dim_ig_s0,
    dim_mod_s0,
    dim_sb_s3,
    dim_b_s5,
    dim_erase_s11,
    dim_ncode_s17,
    dim_zero_s19,
    dim_llr_s12,
    dim_nsat_s12,
    dim_xmh_s19,
    dim_sbar_s20,
    dim_dft_s20
);
  `include "bz_defs.vh"
  `include "bz_demap.vh"

  localparam integer WIDE_W = 2 * BZ_MANT_W;
  localparam integer LAM_SUM_W = DM_T_W + 1;
  localparam integer SOFT_PROD_W = 2 * DM_SOFT_W;
  localparam integer SB_RND_W = DM_SOFT_W - 2;
  localparam signed [DM_SHIFT_W-1:0] LAM_SHIFT_MAX = 10'sd63;
  localparam signed [DM_SHIFT_W-1:0] LAM_SHIFT_BASE = 10'sd11;
  localparam integer FLOOR_W = DM_PROD_W + 1;
  localparam signed [DM_SHIFT_W-1:0] LAM_IN_WIDTH = DM_PROD_W[DM_SHIFT_W-1:0];
  localparam [DM_SHIFT_W-1:0] LAM_OUT_WIDTH = BZ_LAMBDA_W[DM_SHIFT_W-1:0];
  localparam signed [DM_SHIFT_W-1:0] T_IN_WIDTH = BZ_MANT_W[DM_SHIFT_W-1:0];
  localparam [DM_SHIFT_W-1:0] T_OUT_WIDTH = DM_T_W[DM_SHIFT_W-1:0];
  localparam integer F_W = BZ_MANT_W + 1;
  localparam signed [F_W:0] XT_MAX = 20'sd131071;
  localparam signed [F_W:0] XT_MIN = -20'sd131072;
  localparam signed [DM_SHIFT_W-1:0] IG_IN_WIDTH = DM_PROD_W[DM_SHIFT_W-1:0];
  localparam [DM_SHIFT_W-1:0] IG_OUT_WIDTH = BZ_LAMBDA_W[DM_SHIFT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire dim_en;
  input wire dim_hold_s1;
  input wire [BZ_MANT_W-1:0] dim_y_s0;
  input wire [BZ_F_W-1:0] dim_ig_s0;
  input wire [1:0] dim_mod_s0;
  input wire [BZ_MANT_W-1:0] dim_sb_s3;
  input wire [BZ_F_W-1:0] dim_b_s5;
  input wire dim_erase_s11;
  input wire [1:0] dim_ncode_s17;
  input wire dim_zero_s19;
  output wire [DM_MB_MAX*BZ_LLR_W-1:0] dim_llr_s12;
  output wire [DM_NSAT_W-1:0] dim_nsat_s12;
  output wire [DM_XMH_W-1:0] dim_xmh_s19;
  output wire [BZ_MANT_W-1:0] dim_sbar_s20;
  output wire [BZ_MANT_W-1:0] dim_dft_s20;

  integer k;

  // Bias removal
  // IG is the same for both dimensions of a lane, so the keep holds one
  // mantissa register per multiplier instead of a merged, shared one.
  reg signed [BZ_MANT_W-1:0] dm_y_s1;
  (* keep *) reg [BZ_FM_W-1:0] dm_igm_s1;
  reg signed [BZ_FE_W-1:0] dm_ige_s1;
  reg signed [DM_PROD_W-1:0] dm_p_s2;
  wire signed [DM_SHIFT_W-1:0] dm_ig_shift = -{{(DM_SHIFT_W - BZ_FE_W) {dm_ige_s1[BZ_FE_W-1]}}, dm_ige_s1};
  wire signed [DM_SHIFT_W-1:0] dm_ig_right_amt = (dm_ig_shift > IG_IN_WIDTH) ? IG_IN_WIDTH : dm_ig_shift;
  wire [DM_SHIFT_W-1:0] dm_ig_left_amt = -dm_ig_shift;
  reg dm_ig_right_s2;
  reg [DM_SHIFT_W-1:0] dm_ig_right_amt_s2;
  reg [DM_SHIFT_W-1:0] dm_ig_left_amt_s2;
  reg dm_ig_left_big_s2;
  wire signed [DM_PROD_W-1:0] dm_ig_floor;
  wire signed [DM_PROD_W+BZ_LAMBDA_W-1:0] dm_ig_left;
  wire dm_ig_left_fits;
  wire [BZ_LAMBDA_W-1:0] dm_ig_left_sat;
  reg signed [FLOOR_W-1:0] dm_floor_s3;
  // The sum's LSB is the rounding remainder
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FLOOR_W:0] dm_f_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [FLOOR_W-1:0] dm_f_full;
  reg signed [F_W-1:0] dm_f_s4;
  reg signed [BZ_MANT_W-1:0] dm_sb_s4;

  // Grid scaling
  reg [BZ_FM_W-1:0] dm_sqes;
  // One SQES register per multiplier
  (* keep *) reg [BZ_FM_W-1:0] dm_sqes_f_s4;
  (* keep *) reg [BZ_FM_W-1:0] dm_sqes_sb_s4;
  wire signed [F_W:0] dm_xt_sum = {dm_sb_s4[BZ_MANT_W-1], dm_sb_s4[BZ_MANT_W-1], dm_sb_s4} +
      {dm_f_s4[F_W-1], dm_f_s4};
  wire signed [BZ_FE_W-1:0] dm_be_s5 = dim_b_s5[BZ_F_W-1:BZ_FM_W];
  reg signed [DM_PROD_W-1:0] dm_pf_s5;
  reg signed [DM_PROD_W-1:0] dm_psb_s5;
  reg dm_xt_hi_s5;
  reg dm_xt_lo_s5;
  reg [BZ_MANT_W-1:0] dm_yg_hi;
  reg [BZ_MANT_W-1:0] dm_yg_lo;
  // Rounding sums. The dropped low bits are the remainder, and soft means,
  // sbar and dft_in stay within their stored widths, so top bits copy the sign.
  /* verilator lint_off UNUSEDSIGNAL */  // remainders and sign copies above
  wire signed [DM_PROD_W-1:0] dm_yg_sum;
  wire signed [DM_SOFT_W:0] dm_soft_last_sum;
  wire signed [SOFT_PROD_W-1:0] dm_pm1_sum;
  wire signed [SOFT_PROD_W-1:0] dm_pm2_sum;
  wire signed [SOFT_PROD_W-1:0] dm_pm3_sum;
  wire signed [WIDE_W-1:0] dm_sbar_sum;
  wire signed [WIDE_W-1:0] dm_dft_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DM_PROD_W-17:0] dm_yg_rnd;
  reg signed [BZ_MANT_W-1:0] dm_yg_s6;
  (* keep *) reg [BZ_FM_W-1:0] dm_bm_s6;
  reg [BZ_FM_W-1:0] dm_bt_s6;
  reg signed [BZ_FE_W-1:0] dm_be_s6;

  // Max-log LLRs
  reg signed [DM_PROD_W-1:0] dm_pl_s7;
  wire signed [DM_T_W-1:0] dm_t_ofs[1:DM_MB_MAX-1];
  wire signed [DM_SHIFT_W-1:0] dm_lam_shift_raw = LAM_SHIFT_BASE - {{(DM_SHIFT_W - BZ_FE_W) {dm_be_s6[BZ_FE_W-1]}}, dm_be_s6};
  wire signed [DM_SHIFT_W-1:0] dm_lam_shift = (dm_lam_shift_raw > LAM_SHIFT_MAX) ? LAM_SHIFT_MAX : dm_lam_shift_raw;
  wire signed [DM_SHIFT_W-1:0] dm_lam_right_amt = (dm_lam_shift > LAM_IN_WIDTH) ? LAM_IN_WIDTH : dm_lam_shift;
  wire [DM_SHIFT_W-1:0] dm_lam_left_amt = -dm_lam_shift;
  reg dm_lam_right_s7;
  reg [DM_SHIFT_W-1:0] dm_lam_floor_amt_s7;
  reg [DM_SHIFT_W-1:0] dm_lam_left_amt_s7;
  reg dm_lam_left_big_s7;
  wire signed [BZ_LAMBDA_W-1:0] dm_lam0;
  reg signed [BZ_LAMBDA_W-1:0] dm_lam0_s8;
  reg signed [DM_T_W-1:0] dm_t1_s8;
  reg signed [DM_T_W-1:0] dm_t2_s8;
  reg signed [DM_T_W-1:0] dm_t3_s8;
  reg signed [BZ_LAMBDA_W-1:0] dm_lam1_s9;
  reg signed [DM_T_W-1:0] dm_t2_s9;
  reg signed [DM_T_W-1:0] dm_t3_s9;
  reg signed [BZ_LAMBDA_W-1:0] dm_lam2_s10;
  reg signed [DM_T_W-1:0] dm_t3_s10;
  reg signed [BZ_LAMBDA_W-1:0] dm_lam3_s11;
  reg [BZ_LLR_W-1:0] dm_llr0_s9;
  reg [BZ_LLR_W-1:0] dm_llr0_s10;
  reg [BZ_LLR_W-1:0] dm_llr1_s10;
  reg [BZ_LLR_W-1:0] dm_llr0_s11;
  reg [BZ_LLR_W-1:0] dm_llr1_s11;
  reg [BZ_LLR_W-1:0] dm_llr2_s11;
  reg dm_sat_s9;
  reg [1:0] dm_sat_s10;
  reg [2:0] dm_sat_s11;
  wire [BZ_LLR_W-1:0] dm_llr3;
  wire dm_sat3;
  reg [DM_MB_MAX*BZ_LLR_W-1:0] dm_llr_s12;
  reg [DM_NSAT_W-1:0] dm_nsat_s12;

  // Soft bits and the first soft-mean step
  wire [BZ_LLR_W-1:0] dm_llr_sel[0:DM_MB_MAX-1];
  wire [15:0] dm_tanh[0:DM_MB_MAX-1];
  wire signed [DM_SOFT_W-1:0] dm_soft[0:DM_MB_MAX-1];
  reg signed [DM_SOFT_W-1:0] dm_soft_last;
  wire signed [SB_RND_W-1:0] dm_soft_last_rnd;
  reg signed [DM_SOFT_W-1:0] dm_sb0_s12;
  reg signed [DM_SOFT_W-1:0] dm_sb1_s12;
  reg signed [DM_SOFT_W-1:0] dm_sb2_s12;
  reg signed [DM_VMEAN_W-1:0] dm_v_s12;
  reg [DM_MB_MAX-1:0] dm_neg;
  reg signed [DM_XH_W-1:0] dm_xh;
  reg signed [DM_XH_W-1:0] dm_xh_s12;

  // Nested soft mean, three product steps
  reg signed [SOFT_PROD_W-1:0] dm_pm1_s13;
  reg signed [DM_VMEAN_W-1:0] dm_v_s13;
  reg signed [DM_SOFT_W-1:0] dm_sb0_s13;
  reg signed [DM_SOFT_W-1:0] dm_sb1_s13;
  reg signed [DM_XH_W-1:0] dm_xh_s13;
  wire signed [DM_VMEAN_W-1:0] dm_pm1_rnd;
  reg signed [DM_VMEAN_W-1:0] dm_v_s14;
  reg signed [DM_SOFT_W-1:0] dm_sb0_s14;
  reg signed [DM_SOFT_W-1:0] dm_sb1_s14;
  reg signed [DM_XH_W-1:0] dm_xh_s14;
  reg signed [SOFT_PROD_W-1:0] dm_pm2_s15;
  reg signed [DM_VMEAN_W-1:0] dm_v_s15;
  reg signed [DM_SOFT_W-1:0] dm_sb0_s15;
  reg signed [DM_XH_W-1:0] dm_xh_s15;
  wire signed [DM_VMEAN_W-1:0] dm_pm2_rnd;
  wire signed [DM_VMEAN_W-1:0] dm_c2;
  reg signed [DM_VMEAN_W-1:0] dm_v_s16;
  reg signed [DM_SOFT_W-1:0] dm_sb0_s16;
  reg signed [DM_XH_W-1:0] dm_xh_s16;
  reg signed [SOFT_PROD_W-1:0] dm_pm3_s17;
  reg signed [DM_VMEAN_W-1:0] dm_v_s17;
  reg signed [DM_XH_W-1:0] dm_xh_s17;
  wire signed [DM_VMEAN_W-1:0] dm_pm3_rnd;
  (* keep *) reg signed [DM_VMEAN_W-1:0] dm_xm_sb_s18;
  (* keep *) reg signed [DM_VMEAN_W-1:0] dm_xm_df_s18;
  (* keep *) reg signed [DM_VMEAN_W-1:0] dm_xm_h_s18;
  reg signed [DM_XH_W-1:0] dm_xh_s18;

  // Write-back and DFT input
  reg [BZ_FM_W-1:0] dm_isq;
  reg [BZ_FM_W-1:0] dm_isq_n;
  (* keep *) reg [BZ_FM_W-1:0] dm_isq_s18;
  (* keep *) reg [BZ_FM_W-1:0] dm_isq_n_s18;
  reg signed [WIDE_W-1:0] dm_psb_s19;
  reg signed [WIDE_W-1:0] dm_pdf_s19;
  reg signed [DM_XMH_W-1:0] dm_xmh_s19;
  reg [BZ_MANT_W-1:0] dm_sbar_s20;
  reg [BZ_MANT_W-1:0] dm_dft_s20;

  // Modulation travels with the sample
  reg [1:0] dm_mod_q[1:DM_S_NCODE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 1; k <= DM_S_NCODE; k = k + 1) begin
        dm_mod_q[k] <= 2'd0;
      end
    end else begin
      if (dim_en || dim_hold_s1) begin
        dm_mod_q[1] <= dim_mod_s0;
      end
      if (dim_en) begin
        for (k = 2; k <= DM_S_NCODE; k = k + 1) begin
          dm_mod_q[k] <= dm_mod_q[k-1];
        end
      end
    end
  end

  // Stages 1 to 4: f = rnd(y * IG.m, -IG.e). The shift is decoded beside the
  // product and applied in stage 3, and stage 4 rounds. Instead of the 20-bit
  // clamp of rnd() we clamp f to 19 bits, which changes no xt = sat(sb + f, 18)
  // because sb stays within 18 bits.
  assign dm_ig_floor = dm_p_s2 >>> (dm_ig_right_amt_s2 - 1'b1);
  assign dm_ig_left = {{BZ_LAMBDA_W{dm_p_s2[DM_PROD_W-1]}}, dm_p_s2} <<< dm_ig_left_amt_s2;
  assign dm_ig_left_fits = (&dm_ig_left[DM_PROD_W+BZ_LAMBDA_W-1:BZ_LAMBDA_W-1]) ||
      (~|dm_ig_left[DM_PROD_W+BZ_LAMBDA_W-1:BZ_LAMBDA_W-1]);
  assign dm_ig_left_sat = (~|dm_p_s2) ? {BZ_LAMBDA_W{1'b0}} :
      (dm_ig_left_big_s2 || !dm_ig_left_fits) ?
      {dm_p_s2[DM_PROD_W-1], {(BZ_LAMBDA_W - 1) {~dm_p_s2[DM_PROD_W-1]}}} :
      dm_ig_left[BZ_LAMBDA_W-1:0];

  assign dm_f_sum  = {dm_floor_s3[FLOOR_W-1], dm_floor_s3} + 1'b1;
  assign dm_f_full = dm_f_sum[FLOOR_W:1];

  always @(posedge clk) begin
    if (dim_en && !dim_hold_s1) begin
      dm_y_s1 <= dim_y_s0;
    end
    if (dim_en || dim_hold_s1) begin
      dm_igm_s1 <= dim_ig_s0[BZ_FM_W-1:0];
      dm_ige_s1 <= dim_ig_s0[BZ_F_W-1:BZ_FM_W];
    end
  end

  always @(posedge clk) begin
    if (dim_en) begin
      dm_p_s2 <= dm_y_s1 * $signed({1'b0, dm_igm_s1});
      dm_ig_right_s2 <= (dm_ig_shift > 0);
      dm_ig_right_amt_s2 <= dm_ig_right_amt;
      dm_ig_left_amt_s2 <= dm_ig_left_amt;
      dm_ig_left_big_s2 <= (dm_ig_left_amt >= IG_OUT_WIDTH);

      if (dm_ig_right_s2) begin
        dm_floor_s3 <= {dm_ig_floor[DM_PROD_W-1], dm_ig_floor};
      end else begin
        dm_floor_s3 <= {
          {(FLOOR_W - BZ_LAMBDA_W - 1) {dm_ig_left_sat[BZ_LAMBDA_W-1]}}, dm_ig_left_sat, 1'b0
        };
      end

      dm_f_s4 <= sat_f(dm_f_full);
      dm_sb_s4 <= dim_sb_s3;
      dm_sqes_f_s4 <= dm_sqes;
      dm_sqes_sb_s4 <= dm_sqes;
    end
  end

  // Stages 5 and 6: yg = sat(rnd(xt * SQES, 16), 18), SQES selected in stage 4.
  // sb comes a stage after the product with IG, too late to form xt before
  // this product, so we multiply sb and f apart and add the products. Where
  // sb + f saturates, yg is the fixed value of the saturated xt.
  always @(*) begin
    case (dm_mod_q[3])
      BZ_MOD_QPSK: dm_sqes = DM_SQES_QPSK;
      BZ_MOD_16Q:  dm_sqes = DM_SQES_16Q;
      BZ_MOD_64Q:  dm_sqes = DM_SQES_64Q;
      default:     dm_sqes = DM_SQES_256Q;
    endcase
  end

  always @(*) begin
    case (dm_mod_q[5])
      BZ_MOD_QPSK: {dm_yg_hi, dm_yg_lo} = {DM_YG_HI_QPSK, DM_YG_LO_QPSK};
      BZ_MOD_16Q:  {dm_yg_hi, dm_yg_lo} = {DM_YG_HI_16Q, DM_YG_LO_16Q};
      BZ_MOD_64Q:  {dm_yg_hi, dm_yg_lo} = {DM_YG_HI_64Q, DM_YG_LO_64Q};
      default:     {dm_yg_hi, dm_yg_lo} = {DM_YG_HI_256Q, DM_YG_LO_256Q};
    endcase
  end

  // The products' sum is read only where xt did not saturate, and then fits
  assign dm_yg_sum = dm_pf_s5 + dm_psb_s5 + 36'sd32768;
  assign dm_yg_rnd = dm_yg_sum[DM_PROD_W-1:16];

  always @(posedge clk) begin
    if (dim_en) begin
      dm_pf_s5 <= dm_f_s4 * $signed({1'b0, dm_sqes_f_s4});
      dm_psb_s5 <= dm_sb_s4 * $signed({1'b0, dm_sqes_sb_s4});
      dm_xt_hi_s5 <= (dm_xt_sum > XT_MAX);
      dm_xt_lo_s5 <= (dm_xt_sum < XT_MIN);

      if (dm_xt_hi_s5) begin
        dm_yg_s6 <= dm_yg_hi;
      end else if (dm_xt_lo_s5) begin
        dm_yg_s6 <= dm_yg_lo;
      end else begin
        dm_yg_s6 <= sat18(dm_yg_rnd);
      end
      dm_bm_s6  <= dim_b_s5[BZ_FM_W-1:0];
      dm_bt_s6  <= dim_b_s5[BZ_FM_W-1:0];
      dm_be_s6  <= dim_b_s5[BZ_F_W-1:BZ_FM_W];
    end
  end

  // Stages 7 to 12: lambda chain, T[k] = rnd(B.m, -B.e - (mb - k)). T[k] is
  // first read in stage 8 + k, so its rounding is split like the IG one: the
  // shift is decoded in stage 6, applied in stage 7 and rounded in stage 8.
  genvar gk;
  generate
    for (gk = 1; gk < DM_MB_MAX; gk = gk + 1) begin : g_tofs
      wire signed [DM_SHIFT_W-1:0] shift = -{{(DM_SHIFT_W - BZ_FE_W) {dm_be_s5[BZ_FE_W-1]}}, dm_be_s5} -
          $signed(
          {{(DM_SHIFT_W - 2) {1'b0}}, dm_mod_q[5]}
      ) - 10'sd1 + gk;
      wire signed [DM_SHIFT_W-1:0] right_amt = (shift > T_IN_WIDTH) ? T_IN_WIDTH : shift;
      wire [DM_SHIFT_W-1:0] left_amt = -shift;
      reg right_s6;
      reg [DM_SHIFT_W-1:0] right_amt_s6;
      reg [DM_SHIFT_W-1:0] left_amt_s6;
      reg left_big_s6;

      wire signed [BZ_MANT_W-1:0] t_in = {1'b0, dm_bt_s6};
      wire signed [BZ_MANT_W-1:0] floor = t_in >>> (right_amt_s6 - 1'b1);
      wire signed [BZ_MANT_W+DM_T_W-1:0] left = {{DM_T_W{1'b0}}, t_in} <<< left_amt_s6;
      wire left_fits = (&left[BZ_MANT_W+DM_T_W-1:DM_T_W-1]) || (~|left[BZ_MANT_W+DM_T_W-1:DM_T_W-1]);
      wire [DM_T_W-1:0] left_sat = (~|dm_bt_s6) ? {DM_T_W{1'b0}} :
          (left_big_s6 || !left_fits) ? {1'b0, {(DM_T_W - 1) {1'b1}}} : left[DM_T_W-1:0];
      reg right_s7;
      reg signed [DM_T_W-1:0] value_s7;
      // The sum's LSB is the rounding remainder
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DM_T_W:0] round_sum = {value_s7[DM_T_W-1], value_s7} + 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (dim_en) begin
          right_s6 <= (shift > 0);
          right_amt_s6 <= right_amt;
          left_amt_s6 <= left_amt;
          left_big_s6 <= (left_amt >= T_OUT_WIDTH);

          right_s7 <= right_s6;
          if (right_s6) begin
            value_s7 <= {{(DM_T_W - BZ_MANT_W) {floor[BZ_MANT_W-1]}}, floor};
          end else begin
            value_s7 <= left_sat;
          end
        end
      end

      assign dm_t_ofs[gk] = right_s7 ? round_sum[DM_T_W:1] : value_s7;
    end
  endgenerate

  bz_demap_rndsat #(
      .IW(DM_PROD_W),
      .OW(BZ_LAMBDA_W),
      .SW(DM_SHIFT_W)
  ) u_lam_rnd (
      .rs_in(dm_pl_s7),
      .rs_right(dm_lam_right_s7),
      .rs_floor_amt(dm_lam_floor_amt_s7),
      .rs_left_amt(dm_lam_left_amt_s7),
      .rs_left_big(dm_lam_left_big_s7),
      .rs_out(dm_lam0)
  );

  assign dm_llr3 = sat8(dm_lam3_s11);
  assign dm_sat3 = lamsat(dm_lam3_s11[BZ_LAMBDA_W-1:BZ_LLR_W-1]);

  always @(posedge clk) begin
    if (dim_en) begin
      dm_pl_s7 <= dm_yg_s6 * $signed({1'b0, dm_bm_s6});
      dm_lam_right_s7 <= (dm_lam_shift > 0);
      dm_lam_floor_amt_s7 <= dm_lam_right_amt - 1'b1;
      dm_lam_left_amt_s7 <= dm_lam_left_amt;
      dm_lam_left_big_s7 <= (dm_lam_left_amt >= LAM_OUT_WIDTH);

      dm_lam0_s8 <= dm_lam0;
      dm_t1_s8 <= dm_t_ofs[1];
      dm_t2_s8 <= dm_t_ofs[2];
      dm_t3_s8 <= dm_t_ofs[3];

      dm_lam1_s9 <= lamstep(dm_t1_s8, dm_lam0_s8);
      dm_llr0_s9 <= sat8(dm_lam0_s8);
      dm_sat_s9 <= lamsat(dm_lam0_s8[BZ_LAMBDA_W-1:BZ_LLR_W-1]);
      dm_t2_s9 <= dm_t2_s8;
      dm_t3_s9 <= dm_t3_s8;

      dm_lam2_s10 <= lamstep(dm_t2_s9, dm_lam1_s9);
      dm_llr0_s10 <= dm_llr0_s9;
      dm_llr1_s10 <= sat8(dm_lam1_s9);
      dm_sat_s10 <= {lamsat(dm_lam1_s9[BZ_LAMBDA_W-1:BZ_LLR_W-1]), dm_sat_s9};
      dm_t3_s10 <= dm_t3_s9;

      dm_lam3_s11 <= lamstep(dm_t3_s10, dm_lam2_s10);
      dm_llr0_s11 <= dm_llr0_s10;
      dm_llr1_s11 <= dm_llr1_s10;
      dm_llr2_s11 <= sat8(dm_lam2_s10);
      dm_sat_s11 <= {lamsat(dm_lam2_s10[BZ_LAMBDA_W-1:BZ_LLR_W-1]), dm_sat_s10};

      if (dim_erase_s11) begin
        dm_llr_s12  <= {(DM_MB_MAX * BZ_LLR_W) {1'b0}};
        dm_nsat_s12 <= {DM_NSAT_W{1'b0}};
      end else begin
        dm_llr_s12  <= {dm_llr3, dm_llr2_s11, dm_llr1_s11, dm_llr0_s11};
        dm_nsat_s12 <= satcount({dm_sat3, dm_sat_s11}, dm_mod_q[11]);
      end
    end
  end

  // Stage 12: soft bits, hard decision and the first soft-mean step
  assign dm_llr_sel[0] = dm_llr0_s11;
  assign dm_llr_sel[1] = dm_llr1_s11;
  assign dm_llr_sel[2] = dm_llr2_s11;
  assign dm_llr_sel[3] = dm_llr3;

  generate
    for (gk = 0; gk < DM_MB_MAX; gk = gk + 1) begin : g_tanh
      wire [BZ_LLR_W-1:0] mag = dm_llr_sel[gk][BZ_LLR_W-1] ? -dm_llr_sel[gk] : dm_llr_sel[gk];
      bz_demap_tanh_table u_tanh (
          .tanh_index(mag),
          .tanh_value(dm_tanh[gk])
      );
      assign dm_soft[gk] = dm_llr_sel[gk][BZ_LLR_W-1] ? -$signed(
          {1'b0, dm_tanh[gk]}
      ) : $signed(
          {1'b0, dm_tanh[gk]}
      );
    end
  endgenerate

  always @(*) begin
    case (dm_mod_q[11])
      BZ_MOD_QPSK: dm_soft_last = dm_soft[0];
      BZ_MOD_16Q:  dm_soft_last = dm_soft[1];
      BZ_MOD_64Q:  dm_soft_last = dm_soft[2];
      default:     dm_soft_last = dm_soft[3];
    endcase
  end

  // rnd(sb * 4096, 15) is rnd(sb, 3), so the first step needs no product
  assign dm_soft_last_sum = {dm_soft_last[DM_SOFT_W-1], dm_soft_last} + 18'sd4;
  assign dm_soft_last_rnd = dm_soft_last_sum[DM_SOFT_W:3];

  // Hard decision, the nested PAM level with s_k = +-1
  always @(*) begin
    for (k = 0; k < DM_MB_MAX; k = k + 1) begin
      dm_neg[k] = dm_llr_sel[k][BZ_LLR_W-1];
    end
    case (dm_mod_q[11])
      BZ_MOD_QPSK: dm_xh = 5'sd1;
      BZ_MOD_16Q:  dm_xh = 5'sd2 - signed_by(dm_neg[1], 5'sd1);
      BZ_MOD_64Q: begin
        dm_xh = 5'sd2 - signed_by(dm_neg[2], 5'sd1);
        dm_xh = 5'sd4 - signed_by(dm_neg[1], dm_xh);
      end
      default: begin
        dm_xh = 5'sd2 - signed_by(dm_neg[3], 5'sd1);
        dm_xh = 5'sd4 - signed_by(dm_neg[2], dm_xh);
        dm_xh = 5'sd8 - signed_by(dm_neg[1], dm_xh);
      end
    endcase
    dm_xh = signed_by(dm_neg[0], dm_xh);
  end

  always @(posedge clk) begin
    if (dim_en) begin
      dm_sb0_s12 <= dm_soft[0];
      dm_sb1_s12 <= dm_soft[1];
      dm_sb2_s12 <= dm_soft[2];
      dm_xh_s12  <= dm_xh;
      if (dm_mod_q[11] == BZ_MOD_QPSK) begin
        dm_v_s12 <= {{(DM_VMEAN_W - SB_RND_W) {dm_soft_last_rnd[SB_RND_W-1]}}, dm_soft_last_rnd};
      end else begin
        dm_v_s12 <= $signed(DM_VM_TWO) -
            {{(DM_VMEAN_W - SB_RND_W) {dm_soft_last_rnd[SB_RND_W-1]}}, dm_soft_last_rnd};
      end
    end
  end

  // Stages 13 to 18: v = 2^(mb-k) * 4096 - rnd(sb_k * v, 15), xm = rnd(sb_0 * v, 15)
  assign dm_pm1_sum = dm_pm1_s13 + 34'sd16384;
  assign dm_pm2_sum = dm_pm2_s15 + 34'sd16384;
  assign dm_pm3_sum = dm_pm3_s17 + 34'sd16384;
  assign dm_pm1_rnd = dm_pm1_sum[DM_VMEAN_W+14:15];
  assign dm_pm2_rnd = dm_pm2_sum[DM_VMEAN_W+14:15];
  assign dm_pm3_rnd = dm_pm3_sum[DM_VMEAN_W+14:15];
  assign dm_c2 = (dm_mod_q[15] == BZ_MOD_256Q) ? $signed(DM_VM_EIGHT) : $signed(DM_VM_FOUR);

  always @(posedge clk) begin
    if (dim_en) begin
      dm_pm1_s13 <= dm_sb2_s12 * dm_v_s12;
      dm_v_s13   <= dm_v_s12;
      dm_sb0_s13 <= dm_sb0_s12;
      dm_sb1_s13 <= dm_sb1_s12;
      dm_xh_s13  <= dm_xh_s12;

      if (dm_mod_q[13] == BZ_MOD_256Q) begin
        dm_v_s14 <= $signed(DM_VM_FOUR) - dm_pm1_rnd;
      end else begin
        dm_v_s14 <= dm_v_s13;
      end
      dm_sb0_s14 <= dm_sb0_s13;
      dm_sb1_s14 <= dm_sb1_s13;
      dm_xh_s14  <= dm_xh_s13;

      dm_pm2_s15 <= dm_sb1_s14 * dm_v_s14;
      dm_v_s15   <= dm_v_s14;
      dm_sb0_s15 <= dm_sb0_s14;
      dm_xh_s15  <= dm_xh_s14;

      if (dm_mod_q[15] == BZ_MOD_64Q || dm_mod_q[15] == BZ_MOD_256Q) begin
        dm_v_s16 <= dm_c2 - dm_pm2_rnd;
      end else begin
        dm_v_s16 <= dm_v_s15;
      end
      dm_sb0_s16 <= dm_sb0_s15;
      dm_xh_s16  <= dm_xh_s15;

      dm_pm3_s17 <= dm_sb0_s16 * dm_v_s16;
      dm_v_s17   <= dm_v_s16;
      dm_xh_s17  <= dm_xh_s16;

      if (dm_mod_q[17] == BZ_MOD_QPSK) begin
        dm_xm_sb_s18 <= dm_v_s17;
        dm_xm_df_s18 <= dm_v_s17;
        dm_xm_h_s18  <= dm_v_s17;
      end else begin
        dm_xm_sb_s18 <= dm_pm3_rnd;
        dm_xm_df_s18 <= dm_pm3_rnd;
        dm_xm_h_s18  <= dm_pm3_rnd;
      end
      dm_xh_s18 <= dm_xh_s17;
      dm_isq_s18 <= dm_isq;
      dm_isq_n_s18 <= dm_isq_n;
    end
  end

  // Stages 19 and 20: sbar, dft_in and xm * xh. The ISQES factors are
  // selected a stage ahead, so the multipliers start from registers.
  always @(*) begin
    case (dm_mod_q[17])
      BZ_MOD_QPSK: begin
        dm_isq   = DM_ISQES_QPSK;
        dm_isq_n = DM_ISQES128_QPSK;
      end
      BZ_MOD_16Q: begin
        dm_isq   = DM_ISQES_16Q;
        dm_isq_n = DM_ISQES128_16Q;
      end
      BZ_MOD_64Q: begin
        dm_isq   = DM_ISQES_64Q;
        dm_isq_n = DM_ISQES128_64Q;
      end
      default: begin
        dm_isq   = DM_ISQES_256Q;
        dm_isq_n = DM_ISQES128_256Q;
      end
    endcase
    if (dim_ncode_s17 != BZ_N128) begin
      dm_isq_n = dm_isq;
    end
  end

  assign dm_sbar_sum = dm_psb_s19 + 36'sd16384;
  assign dm_dft_sum  = dm_pdf_s19 + 36'sd16384;

  always @(posedge clk) begin
    if (dim_en) begin
      dm_psb_s19  <= dm_xm_sb_s18 * $signed({1'b0, dm_isq_s18});
      dm_pdf_s19  <= dm_xm_df_s18 * $signed({1'b0, dm_isq_n_s18});
      dm_xmh_s19  <= dm_xm_h_s18 * dm_xh_s18;

      dm_sbar_s20 <= dim_zero_s19 ? {BZ_MANT_W{1'b0}} : dm_sbar_sum[BZ_MANT_W+14:15];
      dm_dft_s20  <= dim_zero_s19 ? {BZ_MANT_W{1'b0}} : dm_dft_sum[BZ_MANT_W+14:15];
    end
  end

  assign dim_llr_s12  = dm_llr_s12;
  assign dim_nsat_s12 = dm_nsat_s12;
  assign dim_xmh_s19  = dm_xmh_s19;
  assign dim_sbar_s20 = dm_sbar_s20;
  assign dim_dft_s20  = dm_dft_s20;

  // Helpers
  function [F_W-1:0] sat_f;
    input signed [FLOOR_W-1:0] value;
    begin
      if ((&value[FLOOR_W-1:F_W-1]) || (~|value[FLOOR_W-1:F_W-1])) begin
        sat_f = value[F_W-1:0];
      end else begin
        sat_f = value[FLOOR_W-1] ? {1'b1, {(F_W - 1) {1'b0}}} : {1'b0, {(F_W - 1) {1'b1}}};
      end
    end
  endfunction

  function [BZ_MANT_W-1:0] sat18;
    input signed [DM_PROD_W-17:0] value;
    begin
      if ((&value[DM_PROD_W-17:BZ_MANT_W-1]) || (~|value[DM_PROD_W-17:BZ_MANT_W-1])) begin
        sat18 = value[BZ_MANT_W-1:0];
      end else begin
        sat18 = value[DM_PROD_W-17] ? {1'b1, {(BZ_MANT_W - 1) {1'b0}}} : {1'b0, {(BZ_MANT_W - 1) {1'b1}}};
      end
    end
  endfunction

  function [BZ_LLR_W-1:0] sat8;
    input signed [BZ_LAMBDA_W-1:0] value;
    begin
      if ((&value[BZ_LAMBDA_W-1:BZ_LLR_W-1]) || (~|value[BZ_LAMBDA_W-1:BZ_LLR_W-1])) begin
        sat8 = value[BZ_LLR_W-1:0];
      end else begin
        sat8 = value[BZ_LAMBDA_W-1] ? {1'b1, {(BZ_LLR_W - 1) {1'b0}}} : {1'b0, {(BZ_LLR_W - 1) {1'b1}}};
      end
    end
  endfunction

  // lam above 127 or below -128
  function lamsat;
    input [BZ_LAMBDA_W-BZ_LLR_W:0] upper;
    begin
      lamsat = !((&upper) || (~|upper));
    end
  endfunction

  function signed [DM_XH_W-1:0] signed_by;
    input neg;
    input signed [DM_XH_W-1:0] value;
    begin
      signed_by = neg ? -value : value;
    end
  endfunction

  // sat(T - |lam|, 20) with T never negative
  function [BZ_LAMBDA_W-1:0] lamstep;
    input signed [DM_T_W-1:0] tk;
    input signed [BZ_LAMBDA_W-1:0] lam;
    reg signed [LAM_SUM_W-1:0] sum;
    begin
      if (lam[BZ_LAMBDA_W-1]) begin
        sum = {tk[DM_T_W-1], tk} + {{(LAM_SUM_W - BZ_LAMBDA_W) {lam[BZ_LAMBDA_W-1]}}, lam};
      end else begin
        sum = {tk[DM_T_W-1], tk} - {{(LAM_SUM_W - BZ_LAMBDA_W) {1'b0}}, lam};
      end
      if ((&sum[LAM_SUM_W-1:BZ_LAMBDA_W-1]) || (~|sum[LAM_SUM_W-1:BZ_LAMBDA_W-1])) begin
        lamstep = sum[BZ_LAMBDA_W-1:0];
      end else begin
        lamstep = sum[LAM_SUM_W-1] ? {1'b1, {(BZ_LAMBDA_W - 1) {1'b0}}} : {1'b0, {(BZ_LAMBDA_W - 1) {1'b1}}};
      end
    end
  endfunction

  // Saturations among the mb valid LLRs
  function [DM_NSAT_W-1:0] satcount;
    input [DM_MB_MAX-1:0] flags;
    input [1:0] mod;
    integer j;
    begin
      satcount = {DM_NSAT_W{1'b0}};
      for (j = 0; j < DM_MB_MAX; j = j + 1) begin
        if (j <= mod && flags[j]) begin
          satcount = satcount + 1'b1;
        end
      end
    end
  endfunction

endmodule
