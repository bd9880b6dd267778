// Data path of the symbols unit. Each issued subcarrier scales its symbols
// by bm, then runs the rows of the Hermitian Am through eight complex
// products, one row a cycle, and rounds the eight sums with one shift g taken
// from the largest part. Items are issued at least eight cycles apart, which
// every per-subcarrier register below relies on, so the pipeline never stalls.
module bz_pc_sym_dp (
    clk,
    rst_n,
    dp_issue,
    dp_sym,
    dp_bm,
    dp_be,
    dp_zero,
    inv_a_sym_rdata,
    dp_out_valid,
    dp_out_u,
    dp_out_f
);

  `include "bz_pc_defs.vh"

  localparam integer DP_BM_OP_W = PC_BM_W + 1;
  localparam integer DP_SB_SHIFT = 15;
  localparam integer DP_P_W = PC_SYM_W + DP_BM_OP_W;
  localparam integer DP_SB_W = PC_U_W;
  localparam integer DP_PROD_W = 2 * PC_AM_W;
  localparam integer DP_S1_W = DP_PROD_W + 1;
  localparam integer DP_HALF_W = DP_PROD_W >> 1;
  localparam integer DP_S2_W = DP_PROD_W + 2;
  localparam integer DP_S3_W = DP_PROD_W + 3;
  localparam integer DP_V_W = DP_PROD_W + 4;
  localparam integer DP_T_W = DP_V_W + 1;
  localparam integer DP_FB_W = 10;
  localparam integer DP_G_W = 5;
  localparam integer DP_ROW_W = 3;
  localparam integer DP_CPLX_AM_W = 2 * PC_AM_W;
  localparam [DP_ROW_W-1:0] DP_ROW_LAST = 3'd7;
  localparam signed [DP_FB_W-1:0] DP_F_OFFSET = 10'sd15;
  localparam signed [DP_FB_W-1:0] DP_F_LO = {{(DP_FB_W - PC_F_W) {PC_F_MIN[PC_F_W-1]}}, PC_F_MIN};
  localparam signed [DP_FB_W-1:0] DP_F_HI = {{(DP_FB_W - PC_F_W) {PC_F_MAX[PC_F_W-1]}}, PC_F_MAX};
  localparam integer DP_G_BASE_INT = PC_U_W - 2;
  localparam [DP_G_W-1:0] DP_G_BASE = DP_G_BASE_INT[DP_G_W-1:0];
  localparam signed [DP_P_W-1:0] DP_SB_HALF = 1 <<< (DP_SB_SHIFT - 1);
  localparam signed [DP_T_W-1:0] DP_T_ONE = 1;
  localparam signed [DP_T_W-1:0] DP_U_HI = (1 <<< (PC_U_W - 1)) - 1;
  localparam signed [DP_T_W-1:0] DP_U_LO = -(1 <<< (PC_U_W - 1));

  input wire clk;
  input wire rst_n;

  // Issued item, held until the next issue
  input wire dp_issue;
  input wire [PC_AXIS_W-1:0] dp_sym;
  input wire [PC_BM_W-1:0] dp_bm;
  input wire [PC_BE_W-1:0] dp_be;
  input wire dp_zero;

  input wire [PC_AWORD_W-1:0] inv_a_sym_rdata;

  output wire dp_out_valid;
  output wire [PC_UVEC_W-1:0] dp_out_u;
  output wire [PC_F_W-1:0] dp_out_f;

  // Stage markers
  reg dp_valid_s1;
  reg dp_valid_s2;
  reg dp_row_act_q;
  reg [DP_ROW_W-1:0] dp_row_q;
  reg [5:1] dp_rv_q;
  reg [5:1] dp_rfirst_q;
  reg [5:1] dp_rlast_q;
  reg dp_rv_s6;
  reg dp_rfirst_s6;
  reg dp_rlast_s6;
  reg dp_snap_q;
  reg dp_shift_q;
  reg dp_round_q;

  // Per-subcarrier registers
  reg [PC_A_EA_LSB-1:0] dp_a_q;
  reg signed [DP_SB_W-1:0] dp_sb_q[0:2*PC_NUSR-1];
  reg signed [DP_FB_W-1:0] dp_fbase_q;
  reg signed [DP_FB_W-1:0] dp_fbase_mid;
  reg signed [DP_FB_W-1:0] dp_fbase_hold;
  reg [PC_NUSR-1:0] dp_conj_s1;

  // Subtract selects, one per half of each sum to keep their fan-out low
  (* keep *) reg [PC_NUSR-1:0] dp_neg_re_lo_s2;
  (* keep *) reg [PC_NUSR-1:0] dp_neg_re_hi_s2;
  (* keep *) reg [PC_NUSR-1:0] dp_neg_im_lo_s2;
  (* keep *) reg [PC_NUSR-1:0] dp_neg_im_hi_s2;

  // Row sums
  reg signed [DP_S1_W-1:0] dp_s1_q[0:2*PC_NUSR-1];
  reg signed [DP_S2_W-1:0] dp_s2_q[0:PC_NUSR-1];
  reg signed [DP_S3_W-1:0] dp_s3_q[0:3];
  reg signed [DP_V_W-1:0] dp_bank_q[0:2*PC_NUSR-1];
  reg signed [DP_V_W-1:0] dp_hold_q[0:2*PC_NUSR-1];
  reg [DP_V_W-1:0] dp_or_q;
  reg [DP_G_W-1:0] dp_g_q;
  reg signed [DP_T_W-1:0] dp_t_q[0:2*PC_NUSR-1];
  reg [PC_F_W-1:0] dp_f_q;

  wire signed [DP_P_W-1:0] dp_p[0:2*PC_NUSR-1];
  wire signed [DP_P_W-1:0] dp_sb_next[0:2*PC_NUSR-1];
  wire [DP_CPLX_AM_W-1:0] dp_entry[0:PC_NUSR*PC_NUSR-1];
  wire [2*DP_SB_W-1:0] dp_sb_pair[0:PC_NUSR-1];
  wire signed [DP_PROD_W-1:0] dp_rr[0:PC_NUSR-1];
  wire signed [DP_PROD_W-1:0] dp_ii[0:PC_NUSR-1];
  wire signed [DP_PROD_W-1:0] dp_ri[0:PC_NUSR-1];
  wire signed [DP_PROD_W-1:0] dp_ir[0:PC_NUSR-1];
  wire [DP_S1_W-1:0] dp_re_sum[0:PC_NUSR-1];
  wire [DP_S1_W-1:0] dp_im_sum[0:PC_NUSR-1];
  wire signed [PC_EA_W-1:0] dp_ea = dp_zero ? {PC_EA_W{1'b0}} : inv_a_sym_rdata[PC_A_EA_LSB+:PC_EA_W];
  wire signed [PC_BE_W-1:0] dp_be_s = dp_be;
  wire [DP_V_W-1:0] dp_abs_re;
  wire [DP_V_W-1:0] dp_abs_im;
  wire signed [DP_FB_W-1:0] dp_f_raw;

  genvar gu;
  genvar gw;
  integer i;

  // Symbol scaling, sb = rnd(bm s, 15)
  generate
    for (gu = 0; gu < 2 * PC_NUSR; gu = gu + 1) begin : g_scale
      bz_mul #(
          .A_W(DP_BM_OP_W),
          .B_W(PC_SYM_W)
      ) u_mul (
          .clk  (clk),
          .mul_a({1'b0, dp_bm}),
          .mul_b(dp_sym[gu*PC_SYM_W+:PC_SYM_W]),
          .mul_p(dp_p[gu])
      );

      assign dp_sb_next[gu] = dp_p[gu] + DP_SB_HALF;
    end
  endgenerate

  // Issue markers and the row sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s1 <= 1'b0;
      dp_valid_s2 <= 1'b0;
      dp_row_act_q <= 1'b0;
      dp_row_q <= {DP_ROW_W{1'b0}};
      dp_rv_q <= 5'd0;
      dp_rfirst_q <= 5'd0;
      dp_rlast_q <= 5'd0;
      dp_rv_s6 <= 1'b0;
      dp_rfirst_s6 <= 1'b0;
      dp_rlast_s6 <= 1'b0;
      dp_snap_q <= 1'b0;
      dp_shift_q <= 1'b0;
      dp_round_q <= 1'b0;
    end else begin
      dp_valid_s1 <= dp_issue;
      dp_valid_s2 <= dp_valid_s1;
      if (dp_valid_s2) begin
        dp_row_act_q <= 1'b1;
        dp_row_q <= {DP_ROW_W{1'b0}};
      end else if (dp_row_q == DP_ROW_LAST) begin
        dp_row_act_q <= 1'b0;
      end else if (dp_row_act_q) begin
        dp_row_q <= dp_row_q + 1'b1;
      end
      dp_rv_q <= {dp_rv_q[4:1], dp_row_act_q};
      dp_rfirst_q <= {dp_rfirst_q[4:1], dp_row_act_q && (dp_row_q == {DP_ROW_W{1'b0}})};
      dp_rlast_q <= {dp_rlast_q[4:1], dp_row_act_q && (dp_row_q == DP_ROW_LAST)};
      dp_rv_s6 <= dp_rv_q[5];
      dp_rfirst_s6 <= dp_rfirst_q[5];
      dp_rlast_s6 <= dp_rlast_q[5];
      dp_snap_q <= dp_rv_s6 && dp_rlast_s6;
      dp_shift_q <= dp_snap_q;
      dp_round_q <= dp_shift_q;
    end
  end

  // A word, sb and the exponent base, two cycles after the issue
  assign dp_f_raw = {{(DP_FB_W - PC_EA_W) {dp_ea[PC_EA_W-1]}}, dp_ea} -
      {{(DP_FB_W - PC_BE_W) {dp_be_s[PC_BE_W-1]}}, dp_be_s} - DP_F_OFFSET;

  always @(posedge clk) begin
    if (dp_valid_s2) begin
      dp_a_q <= dp_zero ? {PC_A_EA_LSB{1'b0}} : inv_a_sym_rdata[PC_A_EA_LSB-1:0];
      dp_fbase_q <= dp_f_raw;
      for (i = 0; i < 2 * PC_NUSR; i = i + 1) begin
        dp_sb_q[i] <= dp_sb_next[i][DP_SB_SHIFT+:DP_SB_W];
      end
    end
    if (dp_row_act_q && dp_row_q == DP_ROW_LAST) begin
      dp_fbase_mid <= dp_fbase_q;
    end
  end

  // Full Hermitian Am. Entries below the diagonal are the stored upper ones,
  // and the sums conjugate them, because negating a part of -2^17 would
  // overflow 18 bits.
  generate
    for (gw = 0; gw < PC_NUSR; gw = gw + 1) begin : g_row
      for (gu = 0; gu < PC_NUSR; gu = gu + 1) begin : g_col
        if (gw == gu) begin : g_diag
          assign dp_entry[gw*PC_NUSR+gu] = {{PC_AM_W{1'b0}}, dp_a_q[gw*PC_AM_W+:PC_AM_W]};
        end else if (gw < gu) begin : g_upper
          localparam integer OFF = 7 * gw - ((gw * (gw - 1)) >> 1) + gu - gw - 1;
          assign dp_entry[gw*PC_NUSR+gu] = dp_a_q[PC_A_OFF_LSB+OFF*DP_CPLX_AM_W+:DP_CPLX_AM_W];
        end else begin : g_lower
          localparam integer OFF = 7 * gu - ((gu * (gu - 1)) >> 1) + gw - gu - 1;
          assign dp_entry[gw*PC_NUSR+gu] = dp_a_q[PC_A_OFF_LSB+OFF*DP_CPLX_AM_W+:DP_CPLX_AM_W];
        end
      end
    end
  endgenerate

  // Row products, Am[w][u] sb[u]
  generate
    for (gu = 0; gu < PC_NUSR; gu = gu + 1) begin : g_prod
      assign dp_sb_pair[gu] = {dp_sb_q[2*gu+1], dp_sb_q[2*gu]};

      bz_cmul #(
          .A_W(PC_AM_W),
          .B_W(DP_SB_W)
      ) u_cmul (
          .clk    (clk),
          .cmul_a (dp_entry[dp_row_q*PC_NUSR+gu]),
          .cmul_b (dp_sb_pair[gu]),
          .cmul_rr(dp_rr[gu]),
          .cmul_ii(dp_ii[gu]),
          .cmul_ri(dp_ri[gu]),
          .cmul_ir(dp_ir[gu])
      );

      // Above the diagonal Am sb, below it conj(Am) sb, as x + (y ^ n) + n
      assign dp_re_sum[gu] = {dp_rr[gu][DP_PROD_W-1], dp_rr[gu]} +
          ({dp_ii[gu][DP_PROD_W-1], dp_ii[gu]} ^
           {{(DP_S1_W - DP_HALF_W) {dp_neg_re_hi_s2[gu]}}, {DP_HALF_W{dp_neg_re_lo_s2[gu]}}}) +
          {{(DP_S1_W - 1) {1'b0}}, dp_neg_re_lo_s2[gu]};
      assign dp_im_sum[gu] = {dp_ri[gu][DP_PROD_W-1], dp_ri[gu]} +
          ({dp_ir[gu][DP_PROD_W-1], dp_ir[gu]} ^
           {{(DP_S1_W - DP_HALF_W) {dp_neg_im_hi_s2[gu]}}, {DP_HALF_W{dp_neg_im_lo_s2[gu]}}}) +
          {{(DP_S1_W - 1) {1'b0}}, dp_neg_im_lo_s2[gu]};
    end
  endgenerate

  // Sum stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_conj_s1 <= {PC_NUSR{1'b0}};
      dp_neg_re_lo_s2 <= {PC_NUSR{1'b0}};
      dp_neg_re_hi_s2 <= {PC_NUSR{1'b0}};
      dp_neg_im_lo_s2 <= {PC_NUSR{1'b0}};
      dp_neg_im_hi_s2 <= {PC_NUSR{1'b0}};
    end else begin
      for (i = 0; i < PC_NUSR; i = i + 1) begin
        dp_conj_s1[i] <= dp_row_q > i[DP_ROW_W-1:0];
      end
      dp_neg_re_lo_s2 <= ~dp_conj_s1;
      dp_neg_re_hi_s2 <= ~dp_conj_s1;
      dp_neg_im_lo_s2 <= dp_conj_s1;
      dp_neg_im_hi_s2 <= dp_conj_s1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PC_NUSR; i = i + 1) begin
      dp_s1_q[2*i]   <= dp_re_sum[i];
      dp_s1_q[2*i+1] <= dp_im_sum[i];
    end

    // Pairs of users, real and imaginary parts apart
    for (i = 0; i < 4; i = i + 1) begin
      dp_s2_q[2*i]   <= dp_s1_q[4*i] + dp_s1_q[4*i+2];
      dp_s2_q[2*i+1] <= dp_s1_q[4*i+1] + dp_s1_q[4*i+3];
    end
    for (i = 0; i < 2; i = i + 1) begin
      dp_s3_q[2*i]   <= dp_s2_q[4*i] + dp_s2_q[4*i+2];
      dp_s3_q[2*i+1] <= dp_s2_q[4*i+1] + dp_s2_q[4*i+3];
    end

    // Row bank, newest row in the last two entries
    if (dp_rv_q[5]) begin
      for (i = 0; i < 2 * PC_NUSR - 2; i = i + 1) begin
        dp_bank_q[i] <= dp_bank_q[i+2];
      end
      dp_bank_q[2*PC_NUSR-2] <= dp_s3_q[0] + dp_s3_q[2];
      dp_bank_q[2*PC_NUSR-1] <= dp_s3_q[1] + dp_s3_q[3];
    end
  end

  // Largest part, as the OR of the magnitudes
  assign dp_abs_re = dp_bank_q[2*PC_NUSR-2][DP_V_W-1] ? -dp_bank_q[2*PC_NUSR-2] :
                                                      dp_bank_q[2*PC_NUSR-2];
  assign dp_abs_im = dp_bank_q[2*PC_NUSR-1][DP_V_W-1] ? -dp_bank_q[2*PC_NUSR-1] :
                                                      dp_bank_q[2*PC_NUSR-1];

  always @(posedge clk) begin
    if (dp_rv_s6) begin
      dp_or_q <= (dp_rfirst_s6 ? {DP_V_W{1'b0}} : dp_or_q) | dp_abs_re | dp_abs_im;
    end
    if (dp_rv_s6 && dp_rlast_s6) begin
      for (i = 0; i < 2 * PC_NUSR; i = i + 1) begin
        dp_hold_q[i] <= dp_bank_q[i];
      end
      dp_fbase_hold <= dp_fbase_mid;
    end
  end

  // g = max(0, bitlen(Vmax) - 17)
  function automatic [DP_G_W-1:0] dp_shift_of;
    input [DP_V_W-1:0] value;
    integer b;
    begin
      dp_shift_of = {DP_G_W{1'b0}};
      for (b = PC_U_W - 1; b < DP_V_W; b = b + 1) begin
        if (value[b]) begin
          dp_shift_of = b[DP_G_W-1:0] - DP_G_BASE;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (dp_snap_q) begin
      dp_g_q <= dp_shift_of(dp_or_q);
    end
  end

  // Round by g: t = fl(2v, g), then u = fl(t + 1, 1)
  function automatic [PC_F_W-1:0] dp_clamp_f;
    input signed [DP_FB_W-1:0] value;
    begin
      if (value < DP_F_LO) begin
        dp_clamp_f = PC_F_MIN;
      end else if (value > DP_F_HI) begin
        dp_clamp_f = PC_F_MAX;
      end else begin
        dp_clamp_f = value[PC_F_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (dp_shift_q) begin
      for (i = 0; i < 2 * PC_NUSR; i = i + 1) begin
        dp_t_q[i] <= $signed({dp_hold_q[i], 1'b0}) >>> dp_g_q;
      end
      dp_f_q <= dp_clamp_f(dp_fbase_hold - $signed({{(DP_FB_W - DP_G_W) {1'b0}}, dp_g_q}));
    end
  end

  function automatic [PC_U_W-1:0] dp_round_sat;
    input signed [DP_T_W-1:0] value;
    reg signed [DP_T_W-1:0] r;
    begin
      r = (value + DP_T_ONE) >>> 1;
      if (r > DP_U_HI) begin
        dp_round_sat = DP_U_HI[PC_U_W-1:0];
      end else if (r < DP_U_LO) begin
        dp_round_sat = DP_U_LO[PC_U_W-1:0];
      end else begin
        dp_round_sat = r[PC_U_W-1:0];
      end
    end
  endfunction

  generate
    for (gu = 0; gu < 2 * PC_NUSR; gu = gu + 1) begin : g_out
      assign dp_out_u[gu*PC_U_W+:PC_U_W] = dp_round_sat(dp_t_q[gu]);
    end
  endgenerate

  assign dp_out_valid = dp_round_q;
  assign dp_out_f = dp_f_q;

endmodule
