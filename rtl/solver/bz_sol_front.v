// Solver front end: masking, the residual r = z - G xbar, the loaded matrix
// A = G + diag(Lm) and the pivot floor. The residual runs on one pair of
// users per cycle over four cycles, so its 64 multipliers serve all eight
// users, and r leaves per pair as it is done. The initial sums of the factor
// (P, from A) go to column 0 at stage BZ_SOL_FRONT_LAT, those of the forward
// substitution (X, from r) at the offsets sol_offset gives for column -1.
module bz_sol_front (
    clk,
    rst_n,
    fr_valid_s1,
    fr_gd_s1,
    fr_go_s1,
    fr_s_s1,
    fr_zm_s1,
    fr_xb_s1,
    fr_lu_s1,
    fr_mask_s1,
    fr_erase_s1,
    fr_pass1_s1,
    fr_p_s7,
    fr_x_out,
    fr_lm_s7,
    fr_floor_s7
);
  `include "bz_defs.vh"
  `include "bz_solver.vh"
  `include "bz_sol_func.vh"

  localparam integer ACC_W = BZ_SOL_ACC_W;
  localparam integer CACC_W = BZ_SOL_CACC_W;
  localparam integer PW = BZ_SOL_PROD_W;
  localparam integer MW = BZ_MANT_W;
  localparam integer DW = BZ_SOL_DIAG_W;
  localparam integer AD_W = DW + 2;
  localparam integer RES_FRAC = BZ_SYM_FRAC;
  localparam [RES_FRAC-1:0] RES_HALF = 14'h2000;
  localparam integer NPH = 4;
  localparam integer NPAIR = 2;
  localparam integer NPART = 4;

  input wire clk;
  input wire rst_n;
  input wire fr_valid_s1;
  input wire [BZ_GDIAG_W-1:0] fr_gd_s1;
  input wire [BZ_GOFF_W-1:0] fr_go_s1;
  input wire [BZ_GEXP_W-1:0] fr_s_s1;
  input wire [BZ_Z_W-1:0] fr_zm_s1;
  input wire [BZ_Z_W-1:0] fr_xb_s1;
  input wire [BZ_NUSR*BZ_LU_W-1:0] fr_lu_s1;
  input wire [BZ_NUSR-1:0] fr_mask_s1;
  input wire fr_erase_s1;
  input wire fr_pass1_s1;
  output wire [BZ_SOL_P_W-1:0] fr_p_s7;
  output wire [BZ_SOL_X_W-1:0] fr_x_out;
  output wire [BZ_SOL_LM_W-1:0] fr_lm_s7;
  output reg [DW-1:0] fr_floor_s7;

  genvar u;
  genvar v;
  genvar q;

  // Valid of stages 1 to 9
  reg  [9:2] fr_vld_q;
  wire [9:1] fr_vld = {fr_vld_q, fr_valid_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_vld_q <= 8'd0;
    end else begin
      fr_vld_q <= fr_vld[8:1];
    end
  end

  // Masking, held for the four residual phases. xbar is taken as zero in
  // pass 1, which makes r = zm there.
  reg [BZ_NUSR*MW-1:0] fr_gd_h;
  reg [BZ_GOFF_W-1:0] fr_go_h;
  reg [BZ_Z_W-1:0] fr_zm_h;
  reg [BZ_Z_W-1:0] fr_xb_h;
  reg [BZ_NUSR-1:0] fr_mask_h;
  wire [BZ_SOL_LM_W-1:0] fr_lm_s3;

  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_mask
      always @(posedge clk) begin
        if (fr_valid_s1) begin
          fr_gd_h[u*MW+:MW] <= fr_mask_s1[u] ? fr_gd_s1[u*MW+:MW] : {MW{1'b0}};
          fr_zm_h[u*BZ_CPLX_W+:BZ_CPLX_W] <= (fr_mask_s1[u] && !fr_erase_s1) ?
              fr_zm_s1[u*BZ_CPLX_W+:BZ_CPLX_W] : {BZ_CPLX_W{1'b0}};
          fr_xb_h[u*BZ_CPLX_W+:BZ_CPLX_W] <= fr_pass1_s1 ? {BZ_CPLX_W{1'b0}} :
              fr_xb_s1[u*BZ_CPLX_W+:BZ_CPLX_W];
        end
      end

      for (v = u + 1; v < BZ_NUSR; v = v + 1) begin : g_off
        localparam integer O = u * 7 - u * (u - 1) / 2 + (v - u - 1);
        always @(posedge clk) begin
          if (fr_valid_s1) begin
            fr_go_h[O*BZ_CPLX_W+:BZ_CPLX_W] <= (fr_mask_s1[u] && fr_mask_s1[v]) ?
                fr_go_s1[O*BZ_CPLX_W+:BZ_CPLX_W] : {BZ_CPLX_W{1'b0}};
          end
        end
      end

      // Lm = usat(rnd(Lu, s + 2), 17)
      bz_sol_shrnd #(
          .IN_W (BZ_LU_W + 1),
          .OUT_W(DW),
          .USAT (1)
      ) u_lm (
          .clk(clk),
          .shr_in({1'b0, fr_lu_s1[u*BZ_LU_W+:BZ_LU_W]}),
          .shr_shm1({1'b0, fr_s_s1} + 5'd1),
          .shr_out(fr_lm_s3[u*DW+:DW])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_mask_h <= {BZ_NUSR{1'b0}};
    end else if (fr_valid_s1) begin
      fr_mask_h <= fr_mask_s1;
    end
  end

  // Loaded diagonal and its maximum
  reg [BZ_NUSR*AD_W-1:0] fr_adiag_s4;
  reg [4*AD_W-1:0] fr_amax_s5;
  reg [2*AD_W-1:0] fr_amax_s6;
  wire signed [AD_W-1:0] fr_amax_lo = fr_amax_s6[AD_W-1:0];
  wire signed [AD_W-1:0] fr_amax_hi = fr_amax_s6[2*AD_W-1:AD_W];
  wire signed [AD_W-1:0] fr_amax_top = (fr_amax_lo > fr_amax_hi) ? fr_amax_lo : fr_amax_hi;
  wire signed [AD_W-1:0] fr_amax_shift = fr_amax_top >>> BZ_PIVOT_SHIFT;

  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_diag
      wire signed [AD_W-1:0] sum = $signed(
          {fr_gd_h[u*MW+MW-1], fr_gd_h[u*MW+:MW]}
      ) + $signed(
          {2'b00, fr_lm_s3[u*DW+:DW]}
      );
      always @(posedge clk) begin
        if (!fr_mask_h[u]) begin
          fr_adiag_s4[u*AD_W+:AD_W] <= BZ_INACTIVE_DIAG[AD_W-1:0];
        end else if (sum > $signed({2'b00, {DW{1'b1}}})) begin
          fr_adiag_s4[u*AD_W+:AD_W] <= {2'b00, {DW{1'b1}}};
        end else begin
          fr_adiag_s4[u*AD_W+:AD_W] <= sum;
        end
      end
    end

    for (u = 0; u < 4; u = u + 1) begin : g_max4
      wire signed [AD_W-1:0] lo = fr_adiag_s4[2*u*AD_W+:AD_W];
      wire signed [AD_W-1:0] hi = fr_adiag_s4[(2*u+1)*AD_W+:AD_W];
      always @(posedge clk) begin
        fr_amax_s5[u*AD_W+:AD_W] <= (lo > hi) ? lo : hi;
      end
    end

    for (u = 0; u < 2; u = u + 1) begin : g_max2
      wire signed [AD_W-1:0] lo = fr_amax_s5[2*u*AD_W+:AD_W];
      wire signed [AD_W-1:0] hi = fr_amax_s5[(2*u+1)*AD_W+:AD_W];
      always @(posedge clk) begin
        fr_amax_s6[u*AD_W+:AD_W] <= (lo > hi) ? lo : hi;
      end
    end
  endgenerate

  // floor = max(1, Amax >> 10)
  always @(posedge clk) begin
    if (fr_amax_shift < $signed({{(AD_W - 1) {1'b0}}, 1'b1})) begin
      fr_floor_s7 <= {{(DW - 1) {1'b0}}, 1'b1};
    end else begin
      fr_floor_s7 <= fr_amax_shift[DW-1:0];
    end
  end

  bz_sol_hold #(
      .WIDTH(BZ_SOL_LM_W),
      .DEPTH(4)
  ) u_lm_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(fr_vld[3]),
      .hold_in(fr_lm_s3),
      .hold_out(fr_lm_s7)
  );

  // Initial factor sums P = A 2^12 + 2^11, lower triangle
  wire [BZ_GOFF_W-1:0] fr_go_s7;
  wire [BZ_NUSR*AD_W-1:0] fr_adiag_s7;

  bz_sol_hold #(
      .WIDTH(BZ_GOFF_W),
      .DEPTH(2)
  ) u_go_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(fr_vld[5]),
      .hold_in(fr_go_h),
      .hold_out(fr_go_s7)
  );

  bz_sol_hold #(
      .WIDTH(BZ_NUSR * AD_W),
      .DEPTH(3)
  ) u_adiag_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(fr_vld[4]),
      .hold_in(fr_adiag_s4),
      .hold_out(fr_adiag_s7)
  );

  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_prow
      for (v = 0; v <= u; v = v + 1) begin : g_pcol
        localparam integer PIJ = u * (u + 1) / 2 + v;
        if (v == u) begin : g_diag
          wire [AD_W-1:0] a = fr_adiag_s7[u*AD_W+:AD_W];
          assign fr_p_s7[PIJ*CACC_W+:CACC_W] = {
            {ACC_W{1'b0}}, {(ACC_W - AD_W - BZ_L_FRAC) {a[AD_W-1]}}, a, BZ_SOL_HALF12
          };
        end else begin : g_off
          // A[u][v] = conj(go[v][u]) below the diagonal
          localparam integer O = v * 7 - v * (v - 1) / 2 + (u - v - 1);
          wire [MW-1:0] a_re = fr_go_s7[O*BZ_CPLX_W+:MW];
          wire [MW-1:0] a_im = fr_go_s7[O*BZ_CPLX_W+MW+:MW];
          wire [  MW:0] a_im_neg = {(MW + 1) {1'b0}} - {a_im[MW-1], a_im};
          assign fr_p_s7[PIJ*CACC_W+:CACC_W] = {
            {(ACC_W - MW - 1 - BZ_L_FRAC) {a_im_neg[MW]}},
            a_im_neg,
            BZ_SOL_HALF12,
            {(ACC_W - MW - BZ_L_FRAC) {a_re[MW-1]}},
            a_re,
            BZ_SOL_HALF12
          };
        end
      end
    end
  endgenerate

  // Residual, users 2p and 2p + 1 in phase p: operands selected in stage
  // 2 + p, products 3 + p, partial sums 4 + p, sum 5 + p, r from 7 + p
  wire [NPH-1:0] fr_phase_sel = fr_vld[5:2];
  wire [NPH-1:0] fr_phase_sum = fr_vld[8:5];
  wire [NPAIR*2*ACC_W-1:0] fr_sum_s5;
  wire [BZ_Z_W-1:0] fr_zm_s4;

  bz_sol_hold #(
      .WIDTH(BZ_Z_W),
      .DEPTH(1)
  ) u_zm_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(fr_vld[4]),
      .hold_in(fr_zm_h),
      .hold_out(fr_zm_s4)
  );

  generate
    for (q = 0; q < NPAIR; q = q + 1) begin : g_res
      wire [BZ_NUSR*2*ACC_W-1:0] term;
      wire [BZ_NUSR-1:0] term_lower;

      for (v = 0; v < BZ_NUSR; v = v + 1) begin : g_term
        wire [NPH*BZ_CPLX_W-1:0] g_opt;
        wire [NPH-1:0] lower;
        reg [BZ_CPLX_W-1:0] g_sel;
        reg [BZ_CPLX_W-1:0] g_q;
        reg [BZ_CPLX_W-1:0] x_q;
        reg lower_sel_q;
        reg signed [PW-1:0] rr_q;
        reg signed [PW-1:0] ii_q;
        reg signed [PW-1:0] ri_q;
        reg signed [PW-1:0] ir_q;
        reg lower_q;
        integer ph;

        for (u = 0; u < NPH; u = u + 1) begin : g_choice
          localparam integer ROW = 2 * u + q;
          if (v == ROW) begin : g_diag
            assign g_opt[u*BZ_CPLX_W+:BZ_CPLX_W] = {{MW{1'b0}}, fr_gd_h[ROW*MW+:MW]};
            assign lower[u] = 1'b0;
          end else if (v > ROW) begin : g_upper
            localparam integer O = ROW * 7 - ROW * (ROW - 1) / 2 + (v - ROW - 1);
            assign g_opt[u*BZ_CPLX_W+:BZ_CPLX_W] = fr_go_h[O*BZ_CPLX_W+:BZ_CPLX_W];
            assign lower[u] = 1'b0;
          end else begin : g_lower
            localparam integer O = v * 7 - v * (v - 1) / 2 + (ROW - v - 1);
            assign g_opt[u*BZ_CPLX_W+:BZ_CPLX_W] = fr_go_h[O*BZ_CPLX_W+:BZ_CPLX_W];
            assign lower[u] = 1'b1;
          end
        end

        always @(*) begin
          g_sel = {BZ_CPLX_W{1'b0}};
          for (ph = 0; ph < NPH; ph = ph + 1) begin
            g_sel = g_sel | ({BZ_CPLX_W{fr_phase_sel[ph]}} & g_opt[ph*BZ_CPLX_W+:BZ_CPLX_W]);
          end
        end

        always @(posedge clk) begin
          g_q <= g_sel;
          x_q <= fr_xb_h[v*BZ_CPLX_W+:BZ_CPLX_W];
          lower_sel_q <= |(fr_phase_sel & lower);
        end

        always @(posedge clk) begin
          rr_q <= $signed(g_q[MW-1:0]) * $signed(x_q[MW-1:0]);
          ii_q <= $signed(g_q[2*MW-1:MW]) * $signed(x_q[2*MW-1:MW]);
          ri_q <= $signed(g_q[MW-1:0]) * $signed(x_q[2*MW-1:MW]);
          ir_q <= $signed(g_q[2*MW-1:MW]) * $signed(x_q[MW-1:0]);
          lower_q <= lower_sel_q;
        end

        // -G x, with G = conj(go) below the diagonal. The sign of the
        // imaginary products changes with the phase, so they are inverted
        // here and the carries go into the partial sums.
        wire [ACC_W-1:0] rr_ext = {{(ACC_W - PW) {rr_q[PW-1]}}, rr_q};
        wire [ACC_W-1:0] ii_ext = {{(ACC_W - PW) {ii_q[PW-1]}}, ii_q};
        wire [ACC_W-1:0] ri_ext = {{(ACC_W - PW) {ri_q[PW-1]}}, ri_q};
        wire [ACC_W-1:0] ir_ext = {{(ACC_W - PW) {ir_q[PW-1]}}, ir_q};
        wire [ACC_W-1:0] ii_flip = ii_ext ^ {ACC_W{lower_q}};
        wire [ACC_W-1:0] ir_flip = ir_ext ^ {ACC_W{!lower_q}};
        assign term[v*2*ACC_W+:2*ACC_W] = {ir_flip - ri_ext, ii_flip - rr_ext};
        assign term_lower[v] = lower_q;
      end

      // Partial sums over pairs of users v
      wire [2*NPART*ACC_W-1:0] part;

      for (v = 0; v < NPART; v = v + 1) begin : g_part
        reg signed [ACC_W-1:0] re_q;
        reg signed [ACC_W-1:0] im_q;

        wire [1:0] re_carry = term_lower[2*v+1:2*v];
        wire [1:0] im_carry = ~term_lower[2*v+1:2*v];

        always @(posedge clk) begin
          re_q <= $signed(
              term[(2*v)*2*ACC_W+:ACC_W]
          ) + $signed(
              term[(2*v+1)*2*ACC_W+:ACC_W]
          ) + $signed(
              {{(ACC_W - 1) {1'b0}}, re_carry[0]}
          ) + $signed(
              {{(ACC_W - 1) {1'b0}}, re_carry[1]}
          );
          im_q <= $signed(
              term[(2*v)*2*ACC_W+ACC_W+:ACC_W]
          ) + $signed(
              term[(2*v+1)*2*ACC_W+ACC_W+:ACC_W]
          ) + $signed(
              {{(ACC_W - 1) {1'b0}}, im_carry[0]}
          ) + $signed(
              {{(ACC_W - 1) {1'b0}}, im_carry[1]}
          );
        end

        assign part[v*ACC_W+:ACC_W] = re_q;
        assign part[(NPART+v)*ACC_W+:ACC_W] = im_q;
      end

      // zm 2^14 + 2^13 plus the partial sums
      reg [BZ_CPLX_W-1:0] zm_sel;
      integer ph;

      always @(*) begin
        zm_sel = {BZ_CPLX_W{1'b0}};
        for (ph = 0; ph < NPH; ph = ph + 1) begin
          zm_sel = zm_sel | ({BZ_CPLX_W{fr_phase_sum[ph]}} & fr_zm_s4[(2*ph+q)*BZ_CPLX_W+:BZ_CPLX_W]);
        end
      end

      for (v = 0; v < 2; v = v + 1) begin : g_sum
        wire [MW-1:0] zm = zm_sel[v*MW+:MW];
        wire signed [ACC_W-1:0] zterm = {{(ACC_W - MW - RES_FRAC) {zm[MW-1]}}, zm, RES_HALF};
        reg signed [ACC_W-1:0] sum_q;

        always @(posedge clk) begin
          sum_q <= zterm + $signed(part[(v*NPART)*ACC_W+:ACC_W]) +
              $signed(part[(v*NPART+1)*ACC_W+:ACC_W]) + $signed(part[(v*NPART+2)*ACC_W+:ACC_W]) +
              $signed(part[(v*NPART+3)*ACC_W+:ACC_W]);
        end

        assign fr_sum_s5[(q*2+v)*ACC_W+:ACC_W] = sum_q;
      end
    end
  endgenerate

  // r = sat(rnd(zm 2^14 - S, 14), 18), caught per pair, and the initial
  // forward-substitution sums X[i][8] = r 2^12 + 2^11
  reg [BZ_Z_W-1:0] fr_r_q;

  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_r
      for (v = 0; v < 2; v = v + 1) begin : g_part
        wire [ACC_W-1:0] sum = fr_sum_s5[((u%2)*2+v)*ACC_W+:ACC_W];
        always @(posedge clk) begin
          if (fr_vld[6+u/2]) begin
            fr_r_q[u*BZ_CPLX_W+v*MW+:MW] <=
                sol_sat18({{(48 - ACC_W + RES_FRAC) {sum[ACC_W-1]}}, sum[ACC_W-1:RES_FRAC]});
          end
        end
      end
    end

    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_xrow
      for (v = 0; v < BZ_SOL_NRHS; v = v + 1) begin : g_xcol
        localparam integer XIC = u * BZ_SOL_NRHS + v;
        if (v == BZ_SOL_RHS_R) begin : g_r
          wire [MW-1:0] r_re = fr_r_q[u*BZ_CPLX_W+:MW];
          wire [MW-1:0] r_im = fr_r_q[u*BZ_CPLX_W+MW+:MW];
          assign fr_x_out[XIC*CACC_W+:CACC_W] = {
            {(ACC_W - MW - BZ_L_FRAC) {r_im[MW-1]}},
            r_im,
            BZ_SOL_HALF12,
            {(ACC_W - MW - BZ_L_FRAC) {r_re[MW-1]}},
            r_re,
            BZ_SOL_HALF12
          };
        end else begin : g_zero
          assign fr_x_out[XIC*CACC_W+:CACC_W] = {CACC_W{1'b0}};
        end
      end
    end
  endgenerate

endmodule
