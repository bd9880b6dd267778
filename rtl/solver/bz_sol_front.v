// Solver front end: masking, the loaded diagonal and its equilibration
// exponents q, the scaled matrix A = Q (G + diag(Lm)) Q, the residual
// r = Q (z - G xbar) and the pivot floor. The residual runs on one pair of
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
    fr_p_s8,
    fr_x_out,
    fr_lm_s8,
    fr_qexp_s8,
    fr_floor_s8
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
  localparam integer QW = BZ_SOL_QEXP_W;
  localparam integer BL_W = 5;
  localparam [3:0] RES_SHM1 = 4'd14;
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
  output wire [BZ_SOL_P_W-1:0] fr_p_s8;
  output wire [BZ_SOL_X_W-1:0] fr_x_out;
  output wire [BZ_SOL_LM_W-1:0] fr_lm_s8;
  output wire [BZ_SOL_QX_W-1:0] fr_qexp_s8;
  output wire [DW-1:0] fr_floor_s8;

  function [BL_W-1:0] fr_bitlen;
    input [DW-1:0] value;
    integer bit_idx;
    begin
      fr_bitlen = {BL_W{1'b0}};
      for (bit_idx = 0; bit_idx < DW; bit_idx = bit_idx + 1) begin
        if (value[bit_idx]) begin
          fr_bitlen = bit_idx[BL_W-1:0] + 5'd1;
        end
      end
    end
  endfunction

  genvar u;
  genvar v;
  genvar q;

  // Valid of stages 1 to 10
  reg  [10:2] fr_vld_q;
  wire [10:1] fr_vld = {fr_vld_q, fr_valid_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_vld_q <= 9'd0;
    end else begin
      fr_vld_q <= fr_vld[9:1];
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
  reg [DW-1:0] fr_floor_s7;
  reg [DW-1:0] fr_floor_q;

  always @(posedge clk) begin
    if (fr_amax_shift < $signed({{(AD_W - 1) {1'b0}}, 1'b1})) begin
      fr_floor_s7 <= {{(DW - 1) {1'b0}}, 1'b1};
    end else begin
      fr_floor_s7 <= fr_amax_shift[DW-1:0];
    end
    fr_floor_q <= fr_floor_s7;
  end

  assign fr_floor_s8 = fr_floor_q;

  bz_sol_hold #(
      .WIDTH(BZ_SOL_LM_W),
      .DEPTH(5)
  ) u_lm_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(fr_vld[3]),
      .hold_in(fr_lm_s3),
      .hold_out(fr_lm_s8)
  );

  // Equilibration exponents q = min(7, (bitlen(Amax) - bitlen(Ad)) / 2).
  // The bit length of Amax is that of the OR of all diagonals, which saves
  // the maximum tree. A negative diagonal, which only a corrupt G word can
  // give, has bit length 0. q is held from stage 6 until the residual of the
  // last pair has been shifted in stage 9.
  reg [BZ_NUSR*BL_W-1:0] fr_blen_s5;
  reg [BL_W-1:0] fr_blen_top_s5;
  reg [BZ_NUSR*QW-1:0] fr_qexp_s6;
  reg [BZ_NUSR*DW-1:0] fr_adiag_pos;
  reg [DW-1:0] fr_adiag_or;
  integer n;

  always @(*) begin
    fr_adiag_or = {DW{1'b0}};
    for (n = 0; n < BZ_NUSR; n = n + 1) begin
      fr_adiag_pos[n*DW+:DW] = fr_adiag_s4[n*AD_W+AD_W-1] ? {DW{1'b0}} : fr_adiag_s4[n*AD_W+:DW];
      fr_adiag_or = fr_adiag_or | fr_adiag_pos[n*DW+:DW];
    end
  end

  always @(posedge clk) begin
    fr_blen_top_s5 <= fr_bitlen(fr_adiag_or);
  end

  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_qexp
      // verilator lint_off UNUSEDSIGNAL  // the halving drops bit 0
      wire [BL_W-1:0] gap = fr_blen_top_s5 - fr_blen_s5[u*BL_W+:BL_W];
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        fr_blen_s5[u*BL_W+:BL_W] <= fr_bitlen(fr_adiag_pos[u*DW+:DW]);
      end

      always @(posedge clk) begin
        if (fr_vld[5]) begin
          fr_qexp_s6[u*QW+:QW] <= (gap[BL_W-1:1] > 4'd7) ? 3'd7 : gap[QW:1];
        end
      end
    end
  endgenerate

  bz_sol_hold #(
      .WIDTH(BZ_SOL_QX_W),
      .DEPTH(2)
  ) u_qexp_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(fr_vld[6]),
      .hold_in(fr_qexp_s6),
      .hold_out(fr_qexp_s8)
  );

  // Scaled matrix. The diagonal Ad 2^(2q) stays below 2^17, the off-diagonal
  // go 2^(q[u] + q[v]) saturates to 18 bits. We leave a negative diagonal
  // unscaled to keep it inside the sums. It cannot pass the pivot floor at
  // any scale, so the clamp and every output stay the same.
  wire [BZ_GOFF_W-1:0] fr_go_s7;
  wire [BZ_NUSR*AD_W-1:0] fr_adiag_s7;
  reg [BZ_NUSR*AD_W-1:0] fr_adiag_s8;
  reg [BZ_GOFF_W-1:0] fr_go_s8;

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
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_ascale
      always @(posedge clk) begin
        if (fr_adiag_s7[u*AD_W+AD_W-1]) begin
          fr_adiag_s8[u*AD_W+:AD_W] <= fr_adiag_s7[u*AD_W+:AD_W];
        end else begin
          fr_adiag_s8[u*AD_W+:AD_W] <= fr_adiag_s7[u*AD_W+:AD_W] << {fr_qexp_s6[u*QW+:QW], 1'b0};
        end
      end

      for (v = u + 1; v < BZ_NUSR; v = v + 1) begin : g_off
        localparam integer O = u * 7 - u * (u - 1) / 2 + (v - u - 1);
        wire [MW-1:0] go_re = fr_go_s7[O*BZ_CPLX_W+:MW];
        wire [MW-1:0] go_im = fr_go_s7[O*BZ_CPLX_W+MW+:MW];
        reg  [  QW:0] shift_s7;
        wire [  47:0] wide_re = {{(48 - MW) {go_re[MW-1]}}, go_re} << shift_s7;
        wire [  47:0] wide_im = {{(48 - MW) {go_im[MW-1]}}, go_im} << shift_s7;

        always @(posedge clk) begin
          shift_s7 <= {1'b0, fr_qexp_s6[u*QW+:QW]} + {1'b0, fr_qexp_s6[v*QW+:QW]};
        end

        always @(posedge clk) begin
          fr_go_s8[O*BZ_CPLX_W+:MW] <= sol_sat18(wide_re);
          fr_go_s8[O*BZ_CPLX_W+MW+:MW] <= sol_sat18(wide_im);
        end
      end
    end
  endgenerate

  // Initial factor sums P = A 2^12 + 2^11, lower triangle
  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_prow
      for (v = 0; v <= u; v = v + 1) begin : g_pcol
        localparam integer PIJ = u * (u + 1) / 2 + v;
        if (v == u) begin : g_diag
          wire [AD_W-1:0] a = fr_adiag_s8[u*AD_W+:AD_W];
          assign fr_p_s8[PIJ*CACC_W+:CACC_W] = {
            {ACC_W{1'b0}}, {(ACC_W - AD_W - BZ_L_FRAC) {a[AD_W-1]}}, a, BZ_SOL_HALF12
          };
        end else begin : g_off
          // A[u][v] = conj(go[v][u]) below the diagonal
          localparam integer O = v * 7 - v * (v - 1) / 2 + (u - v - 1);
          wire [MW-1:0] a_re = fr_go_s8[O*BZ_CPLX_W+:MW];
          wire [MW-1:0] a_im = fr_go_s8[O*BZ_CPLX_W+MW+:MW];
          wire [  MW:0] a_im_neg = {(MW + 1) {1'b0}} - {a_im[MW-1], a_im};
          assign fr_p_s8[PIJ*CACC_W+:CACC_W] = {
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
  // 2 + p, products 3 + p, partial sums 4 + p, sum 5 + p, shift by 14 - q
  // 6 + p, r from 8 + p
  wire [NPH-1:0] fr_phase_sel = fr_vld[5:2];
  wire [NPH-1:0] fr_phase_sum = fr_vld[8:5];
  wire [NPH-1:0] fr_phase_shift = fr_vld[9:6];
  wire [NPAIR*2*ACC_W-1:0] fr_half_s7;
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
        wire [BZ_CPLX_W-1:0] x_sel = fr_xb_h[v*BZ_CPLX_W+:BZ_CPLX_W];
        reg lower_sel_q;
        wire signed [PW-1:0] rr_q;
        wire signed [PW-1:0] ii_q;
        wire signed [PW-1:0] ri_q;
        wire signed [PW-1:0] ir_q;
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

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            lower_sel_q <= 1'b0;
            lower_q <= 1'b0;
          end else begin
            lower_sel_q <= |(fr_phase_sel & lower);
            lower_q <= lower_sel_q;
          end
        end

        bz_cmul u_cm (
            .clk(clk),
            .cmul_a(g_sel),
            .cmul_b(x_sel),
            .cmul_rr(rr_q),
            .cmul_ii(ii_q),
            .cmul_ri(ri_q),
            .cmul_ir(ir_q)
        );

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

      // zm 2^15 plus the partial sums, exact
      reg [BZ_CPLX_W-1:0] zm_sel;
      reg [QW-1:0] qexp_sel;
      integer ph;

      always @(*) begin
        zm_sel   = {BZ_CPLX_W{1'b0}};
        qexp_sel = {QW{1'b0}};
        for (ph = 0; ph < NPH; ph = ph + 1) begin
          zm_sel = zm_sel | ({BZ_CPLX_W{fr_phase_sum[ph]}} & fr_zm_s4[(2*ph+q)*BZ_CPLX_W+:BZ_CPLX_W]);
          qexp_sel = qexp_sel | ({QW{fr_phase_shift[ph]}} & fr_qexp_s6[(2*ph+q)*QW+:QW]);
        end
      end

      wire [3:0] shm1 = RES_SHM1 - {1'b0, qexp_sel};

      for (v = 0; v < 2; v = v + 1) begin : g_sum
        wire [MW-1:0] zm = zm_sel[v*MW+:MW];
        wire signed [ACC_W-1:0] zterm = {
          {(ACC_W - MW - BZ_SYM_FRAC - 1) {zm[MW-1]}}, zm, {(BZ_SYM_FRAC + 1) {1'b0}}
        };
        reg signed [ACC_W-1:0] sum_q;
        reg signed [ACC_W-1:0] half_q;

        always @(posedge clk) begin
          sum_q <= zterm + $signed(part[(v*NPART)*ACC_W+:ACC_W]) +
              $signed(part[(v*NPART+1)*ACC_W+:ACC_W]) + $signed(part[(v*NPART+2)*ACC_W+:ACC_W]) +
              $signed(part[(v*NPART+3)*ACC_W+:ACC_W]);
        end

        always @(posedge clk) begin
          half_q <= sum_q >>> shm1;
        end

        assign fr_half_s7[(q*2+v)*ACC_W+:ACC_W] = half_q;
      end
    end
  endgenerate

  // r = sat(rnd(zm 2^15 - S, 15 - q), 18), caught per pair, and the initial
  // forward-substitution sums X[i][8] = r 2^12 + 2^11. In pass 1 S is zero
  // and the rounding is the exact shift zm 2^q.
  reg [BZ_Z_W-1:0] fr_r_q;

  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_r
      for (v = 0; v < 2; v = v + 1) begin : g_part
        wire [ACC_W-1:0] half = fr_half_s7[((u%2)*2+v)*ACC_W+:ACC_W];
        // verilator lint_off UNUSEDSIGNAL  // the halving drops bit 0
        wire [  ACC_W:0] inc = {half[ACC_W-1], half} + {{ACC_W{1'b0}}, 1'b1};
        // verilator lint_on UNUSEDSIGNAL

        always @(posedge clk) begin
          if (fr_vld[7+u/2]) begin
            fr_r_q[u*BZ_CPLX_W+v*MW+:MW] <= sol_sat18({{(48 - ACC_W) {inc[ACC_W]}}, inc[ACC_W:1]});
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
