// One column of the loaded LDL^H, right-looking. The pivot of column COL is
// clamped, normalized and inverted, the column of L is scaled from it, and the
// trailing sums of the factor, of the forward substitution (r and the columns
// of L^-1) and of the gamma terms take their updates from this column.
// Every sum stays exact at its full width and is rounded in the column that
// reads it. The updates share complex multipliers over four phases, so an
// entry leaves BZ_SOL_COL_LAT stages after stage 0 plus the offset that
// sol_offset gives it, and the next column takes it at that offset.
module bz_sol_col (
    clk,
    rst_n,
    col_valid_in,
    col_p_in,
    col_x_in,
    col_l_in,
    col_v_in,
    col_t_in,
    col_lm_in,
    col_qexp_in,
    col_floor_in,
    col_piv_in,
    col_valid_out,
    col_p_out,
    col_x_out,
    col_l_out,
    col_v_out,
    col_t_out,
    col_lm_out,
    col_qexp_out,
    col_floor_out,
    col_piv_out
);
  parameter integer COL = 0;

  `include "bz_defs.vh"
  `include "bz_recip.vh"
  `include "bz_solver.vh"
  `include "bz_sol_func.vh"

  localparam integer ACC_W = BZ_SOL_ACC_W;
  localparam integer CACC_W = BZ_SOL_CACC_W;
  localparam integer DT_W = ACC_W - BZ_L_FRAC;
  localparam integer PW = BZ_SOL_PROD_W;
  localparam integer MW = BZ_MANT_W;
  localparam integer DW = BZ_SOL_DIAG_W;
  localparam integer TW = BZ_SOL_TACC_W;
  localparam integer PJJ = COL * (COL + 1) / 2 + COL;
  localparam integer XJ = COL * BZ_SOL_NRHS;
  localparam integer RCP_END = 2 + BZ_RECIP_LAT;
  localparam integer NPH = 4;
  localparam integer NMSQ = (COL + NPH - 1) / NPH;
  localparam integer NL = 2 * (BZ_NUSR - 1 - COL);
  localparam integer NSC = (NL > COL + 1) ? NL : COL + 1;
  localparam integer TAIL_W = BZ_SOL_COL_LAT - RCP_END;

  input wire clk;
  input wire rst_n;
  input wire col_valid_in;
  // verilator lint_off UNUSEDSIGNAL  // finished entries are not passed on
  input wire [BZ_SOL_P_W-1:0] col_p_in;
  input wire [BZ_SOL_X_W-1:0] col_x_in;
  input wire [BZ_SOL_L_W-1:0] col_l_in;
  input wire [BZ_Z_W-1:0] col_v_in;
  input wire [BZ_SOL_T_W-1:0] col_t_in;
  // verilator lint_on UNUSEDSIGNAL
  input wire [BZ_SOL_LM_W-1:0] col_lm_in;
  input wire [BZ_SOL_QX_W-1:0] col_qexp_in;
  input wire [DW-1:0] col_floor_in;
  input wire [BZ_NUSR-1:0] col_piv_in;
  output wire col_valid_out;
  output wire [BZ_SOL_P_W-1:0] col_p_out;
  output wire [BZ_SOL_X_W-1:0] col_x_out;
  output wire [BZ_SOL_L_W-1:0] col_l_out;
  output wire [BZ_Z_W-1:0] col_v_out;
  output wire [BZ_SOL_T_W-1:0] col_t_out;
  output wire [BZ_SOL_LM_W-1:0] col_lm_out;
  output wire [BZ_SOL_QX_W-1:0] col_qexp_out;
  output wire [DW-1:0] col_floor_out;
  output wire [BZ_NUSR-1:0] col_piv_out;

  genvar i;
  genvar jj;
  genvar c;

  // Valid of every stage, through the reciprocal from stage 2 to 7
  reg [6:1] col_vld_head_q;
  reg [TAIL_W-1:0] col_valid_tail_q;
  wire col_rcp_valid;
  wire [BZ_SOL_COL_LAT:0] col_vld = {col_valid_tail_q, col_rcp_valid, col_vld_head_q, col_valid_in};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_vld_head_q   <= 6'd0;
      col_valid_tail_q <= {TAIL_W{1'b0}};
    end else begin
      col_vld_head_q   <= {col_vld_head_q[5:1], col_valid_in};
      col_valid_tail_q <= {col_valid_tail_q[TAIL_W-2:0], col_rcp_valid};
    end
  end

  assign col_valid_out = col_vld[BZ_SOL_COL_LAT];

  // Pivot inputs
  // The pivot, the floor and the clamp events are registered at the ports,
  // and the clamp is formed in stage 1 ahead of the normalization. The ports
  // come from other layout units, and a compare right behind them missed the
  // port budget.
  reg signed [DT_W-1:0] col_dt_s1;
  reg [DW-1:0] col_floor_s1;
  reg [BZ_NUSR-1:0] col_piv_in_s1;

  always @(posedge clk) begin
    col_dt_s1 <= col_p_in[PJJ*CACC_W+BZ_L_FRAC+:DT_W];
    col_floor_s1 <= col_floor_in;
    col_piv_in_s1 <= col_piv_in;
  end

  // Pivot clamp
  wire signed [DT_W-1:0] col_floor_ext = {{(DT_W - DW) {1'b0}}, col_floor_s1};
  wire col_low = col_dt_s1 < col_floor_ext;
  wire col_high = !col_dt_s1[DT_W-1] && (|col_dt_s1[DT_W-2:DW]);

  reg [DW-1:0] col_d_s1;
  reg [BZ_NUSR-1:0] col_piv_s2;

  always @(*) begin
    if (col_low) begin
      col_d_s1 = col_floor_s1;
    end else if (col_high) begin
      col_d_s1 = {DW{1'b1}};
    end else begin
      col_d_s1 = col_dt_s1[DW-1:0];
    end
  end

  always @(posedge clk) begin
    col_piv_s2 <= col_piv_in_s1 | ({{(BZ_NUSR - 1) {1'b0}}, col_low} << COL);
  end

  // Normalize the pivot
  reg [4:0] col_lz;
  integer k;

  always @(*) begin
    col_lz = 5'd0;
    for (k = 0; k < DW; k = k + 1) begin
      if (col_d_s1[k]) begin
        col_lz = 5'd16 - k[4:0];
      end
    end
  end

  reg [DW-1:0] col_nm_s2;
  reg [BZ_FE_W-1:0] col_ne_s2;

  always @(posedge clk) begin
    col_nm_s2 <= col_d_s1 << col_lz;
    col_ne_s2 <= 8'd0 - {3'd0, col_lz};
  end

  // Reciprocal of the pivot
  wire [NSC*BZ_FM_W-1:0] col_ym_s7;
  wire [BZ_FE_W-1:0] col_ye_s7;

  bz_recip #(
      .COPIES(NSC)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .rcp_in_valid(col_vld[2]),
      .rcp_in_m(col_nm_s2),
      .rcp_in_e(col_ne_s2),
      .rcp_out_valid(col_rcp_valid),
      .rcp_out_m(col_ym_s7),
      .rcp_out_e(col_ye_s7)
  );

  // Shifts f - 1 of the rounding by -ye - 12 (L), -ye - 12 - 2 q (a) and
  // -ye - 15 (v)
  reg [4:0] col_shl_s8;
  reg [4:0] col_shv_s8;
  wire [BZ_FE_W-1:0] col_ye_inv = ~col_ye_s7;
  // verilator lint_off UNUSEDSIGNAL  // the shifts lie in 1 to 21
  wire [BZ_FE_W-1:0] col_shl_full = col_ye_inv - 8'd12;
  wire [BZ_FE_W-1:0] col_shv_full = col_ye_inv - 8'd15;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    col_shl_s8 <= col_shl_full[4:0];
    col_shv_s8 <= col_shv_full[4:0];
  end

  // Loading values and floor travel along
  wire [BZ_SOL_LM_W-1:0] col_lm_s7;

  bz_sol_hold #(
      .WIDTH(BZ_SOL_LM_W),
      .DEPTH(7)
  ) u_lm_dly7 (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(col_vld[0]),
      .hold_in(col_lm_in),
      .hold_out(col_lm_s7)
  );

  bz_sol_hold #(
      .WIDTH(BZ_SOL_LM_W),
      .DEPTH(BZ_SOL_COL_LAT - 7)
  ) u_lm_dly12 (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(col_vld[7]),
      .hold_in(col_lm_s7),
      .hold_out(col_lm_out)
  );

  // verilator lint_off UNUSEDSIGNAL  // a needs q of the users up to the pivot
  wire [BZ_SOL_QX_W-1:0] col_qexp_s8;
  // verilator lint_on UNUSEDSIGNAL

  bz_sol_hold #(
      .WIDTH(BZ_SOL_QX_W),
      .DEPTH(8)
  ) u_qexp_dly8 (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(col_vld[0]),
      .hold_in(col_qexp_in),
      .hold_out(col_qexp_s8)
  );

  bz_sol_hold #(
      .WIDTH(BZ_SOL_QX_W),
      .DEPTH(BZ_SOL_COL_LAT - 8)
  ) u_qexp_dly14 (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(col_vld[8]),
      .hold_in(col_qexp_s8),
      .hold_out(col_qexp_out)
  );

  bz_sol_hold #(
      .WIDTH(DW),
      .DEPTH(BZ_SOL_COL_LAT)
  ) u_floor_dly (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(col_vld[0]),
      .hold_in(col_floor_in),
      .hold_out(col_floor_out)
  );

  bz_sol_hold #(
      .WIDTH(BZ_NUSR),
      .DEPTH(BZ_SOL_COL_LAT - 2)
  ) u_piv_dly (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(col_vld[2]),
      .hold_in(col_piv_s2),
      .hold_out(col_piv_out)
  );

  // Column of uu below the pivot
  // verilator lint_off UNUSEDSIGNAL  // rows at and above the pivot are empty
  wire [BZ_NUSR*BZ_CPLX_W-1:0] col_uu_s6;
  // verilator lint_on UNUSEDSIGNAL
  wire [BZ_NUSR*BZ_CPLX_W-1:0] col_uu_s10;

  generate
    for (i = COL + 1; i < BZ_NUSR; i = i + 1) begin : g_uu
      localparam integer PIJ = i * (i + 1) / 2 + COL;
      wire [ACC_W-1:0] acc_re = col_p_in[PIJ*CACC_W+:ACC_W];
      wire [ACC_W-1:0] acc_im = col_p_in[PIJ*CACC_W+ACC_W+:ACC_W];
      reg [MW-1:0] uu_re_s1;
      reg [MW-1:0] uu_im_s1;

      always @(posedge clk) begin
        uu_re_s1 <= sol_sat18({{(48 - DT_W) {acc_re[ACC_W-1]}}, acc_re[ACC_W-1:BZ_L_FRAC]});
        uu_im_s1 <= sol_sat18({{(48 - DT_W) {acc_im[ACC_W-1]}}, acc_im[ACC_W-1:BZ_L_FRAC]});
      end

      bz_sol_hold #(
          .WIDTH(2 * MW),
          .DEPTH(5)
      ) u_uu_dly6 (
          .clk(clk),
          .rst_n(rst_n),
          .hold_in_valid(col_vld[1]),
          .hold_in({uu_im_s1, uu_re_s1}),
          .hold_out(col_uu_s6[i*BZ_CPLX_W+:BZ_CPLX_W])
      );

      bz_sol_hold #(
          .WIDTH(2 * MW),
          .DEPTH(4)
      ) u_uu_dly10 (
          .clk(clk),
          .rst_n(rst_n),
          .hold_in_valid(col_vld[6]),
          .hold_in(col_uu_s6[i*BZ_CPLX_W+:BZ_CPLX_W]),
          .hold_out(col_uu_s10[i*BZ_CPLX_W+:BZ_CPLX_W])
      );
    end

    for (i = 0; i <= COL; i = i + 1) begin : g_uunone
      assign col_uu_s6[i*BZ_CPLX_W+:BZ_CPLX_W]  = {BZ_CPLX_W{1'b0}};
      assign col_uu_s10[i*BZ_CPLX_W+:BZ_CPLX_W] = {BZ_CPLX_W{1'b0}};
    end
  endgenerate

  // Row COL of the forward substitution: w and L^-1
  // verilator lint_off UNUSEDSIGNAL  // L^-1 has no columns right of the pivot yet
  wire [BZ_SOL_NRHS*BZ_CPLX_W-1:0] col_xrow_s1;
  // verilator lint_on UNUSEDSIGNAL
  wire [BZ_SOL_NRHS*BZ_CPLX_W-1:0] col_xrow_s10;

  generate
    for (c = 0; c < BZ_SOL_NRHS; c = c + 1) begin : g_xrow
      if (c < COL || c == BZ_SOL_RHS_R) begin : g_used
        wire [ACC_W-1:0] acc_re = col_x_in[(XJ+c)*CACC_W+:ACC_W];
        wire [ACC_W-1:0] acc_im = col_x_in[(XJ+c)*CACC_W+ACC_W+:ACC_W];
        reg [MW-1:0] x_re_s1;
        reg [MW-1:0] x_im_s1;

        // Held for the squares of L^-1, which take four cycles
        always @(posedge clk) begin
          if (col_valid_in) begin
            x_re_s1 <= sol_sat18({{(48 - DT_W) {acc_re[ACC_W-1]}}, acc_re[ACC_W-1:BZ_L_FRAC]});
            x_im_s1 <= sol_sat18({{(48 - DT_W) {acc_im[ACC_W-1]}}, acc_im[ACC_W-1:BZ_L_FRAC]});
          end
        end

        assign col_xrow_s1[c*BZ_CPLX_W+:BZ_CPLX_W] = {x_im_s1, x_re_s1};

        bz_sol_hold #(
            .WIDTH(BZ_CPLX_W),
            .DEPTH(9)
        ) u_x_dly (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(col_vld[1]),
            .hold_in({x_im_s1, x_re_s1}),
            .hold_out(col_xrow_s10[c*BZ_CPLX_W+:BZ_CPLX_W])
        );
      end else begin : g_unused
        assign col_xrow_s1[c*BZ_CPLX_W+:BZ_CPLX_W]  = {BZ_CPLX_W{1'b0}};
        assign col_xrow_s10[c*BZ_CPLX_W+:BZ_CPLX_W] = {BZ_CPLX_W{1'b0}};
      end
    end
  endgenerate

  // w for the diagonal scaling
  wire [2*MW-1:0] col_w_s8;

  bz_sol_hold #(
      .WIDTH(2 * MW),
      .DEPTH(7)
  ) u_w_dly (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(col_vld[1]),
      .hold_in(col_xrow_s1[BZ_SOL_RHS_R*BZ_CPLX_W+:BZ_CPLX_W]),
      .hold_out(col_w_s8)
  );

  // Scaling by 1 / d on shared multipliers, operands registered in stage
  // 6 + p: the column of L in phase 0, a = Lm / d in phase 1 and v = w / d in
  // phase 2. The reciprocal holds its result, so ym stays put for all three.
  wire [BZ_NUSR*BZ_CPLX_W-1:0] col_lnew_s10;
  // verilator lint_off UNUSEDSIGNAL  // gamma terms stop at the pivot column
  wire [BZ_NUSR*DW-1:0] col_a_s11;
  // verilator lint_on UNUSEDSIGNAL
  wire [BZ_CPLX_W-1:0] col_v_s12;
  wire [4:0] col_sh_s8 = col_vld[10] ? col_shv_s8 : col_shl_s8;

  generate
    for (i = 0; i < NSC; i = i + 1) begin : g_scale
      wire [MW-1:0] op_l;
      wire [MW-1:0] op_a;
      wire [MW-1:0] op_v;
      reg [MW-1:0] op_q;
      reg signed [PW-1:0] prod_q;

      if (i < NL) begin : g_l
        assign op_l = col_uu_s6[(COL+1+i/2)*BZ_CPLX_W+(i%2)*MW+:MW];
      end else begin : g_nol
        assign op_l = {MW{1'b0}};
      end

      if (i <= COL) begin : g_a
        assign op_a = {1'b0, col_lm_s7[i*DW+:DW]};
      end else begin : g_noa
        assign op_a = {MW{1'b0}};
      end

      if (i < 2) begin : g_v
        assign op_v = col_w_s8[i*MW+:MW];
      end else begin : g_nov
        assign op_v = {MW{1'b0}};
      end

      always @(posedge clk) begin
        op_q <= ({MW{col_vld[6]}} & op_l) | ({MW{col_vld[7]}} & op_a) | ({MW{col_vld[8]}} & op_v);
      end

      always @(posedge clk) begin
        prod_q <= $signed(op_q) * $signed({1'b0, col_ym_s7[i*BZ_FM_W+:BZ_FM_W]});
      end

      if (i < NL || i < 2) begin : g_sat
        wire [MW-1:0] out;

        bz_sol_shrnd #(
            .IN_W (PW),
            .OUT_W(MW),
            .USAT (0)
        ) u_shrnd (
            .clk(clk),
            .shr_in(prod_q),
            .shr_shm1(col_sh_s8),
            .shr_out(out)
        );

        if (i < NL) begin : g_lout
          assign col_lnew_s10[(COL+1+i/2)*BZ_CPLX_W+(i%2)*MW+:MW] = out;
        end

        if (i < 2) begin : g_vout
          assign col_v_s12[i*MW+:MW] = out;
        end
      end

      // The shift of a can reach -9, a left shift, so its input has ten
      // spare bits.
      if (i <= COL) begin : g_usat
        reg [5:0] sha_s9;

        always @(posedge clk) begin
          sha_s9 <= {1'b0, col_shl_s8} - {2'b00, col_qexp_s8[i*BZ_SOL_QEXP_W+:BZ_SOL_QEXP_W], 1'b0};
        end

        bz_sol_shrnd #(
            .IN_W (PW + 10),
            .OUT_W(DW),
            .USAT (1),
            .SH_W (6),
            .LSH  (1)
        ) u_shrnd (
            .clk(clk),
            .shr_in({{10{prod_q[PW-1]}}, prod_q}),
            .shr_shm1(sha_s9),
            .shr_out(col_a_s11[i*DW+:DW])
        );
      end
    end

    for (i = 0; i <= COL; i = i + 1) begin : g_lnone
      assign col_lnew_s10[i*BZ_CPLX_W+:BZ_CPLX_W] = {BZ_CPLX_W{1'b0}};
    end

    for (i = COL + 1; i < BZ_NUSR; i = i + 1) begin : g_anone
      assign col_a_s11[i*DW+:DW] = {DW{1'b0}};
    end
  endgenerate

  // |Mi[COL][c]|^2 = usat(rnd(re^2 + im^2, 12), 17), with user c in phase
  // c % 4 (operands in stage 1 + c % 4) on multiplier pair c / 4
  // verilator lint_off UNUSEDSIGNAL  // the spare entry keeps column 0 legal
  wire [(NMSQ+1)*DW-1:0] col_msq_pool;
  // verilator lint_on UNUSEDSIGNAL

  assign col_msq_pool[NMSQ*DW+:DW] = {DW{1'b0}};

  generate
    for (jj = 0; jj < NMSQ; jj = jj + 1) begin : g_msq_pool
      reg [BZ_CPLX_W-1:0] mi_sel;
      wire signed [PW-1:0] sq_re_q;
      wire signed [PW-1:0] sq_im_q;
      // verilator lint_off UNUSEDSIGNAL  // low bits are rounded away
      reg [PW:0] sum_q;
      // verilator lint_on UNUSEDSIGNAL
      reg [DW-1:0] msq_q;
      integer ph;

      always @(*) begin
        mi_sel = {BZ_CPLX_W{1'b0}};
        for (ph = 0; ph < NPH; ph = ph + 1) begin
          if (jj * NPH + ph < COL) begin
            mi_sel = mi_sel | ({BZ_CPLX_W{col_vld[1+ph]}} & col_xrow_s1[(jj*NPH+ph)*BZ_CPLX_W+:BZ_CPLX_W]);
          end
        end
      end

      // Each square reads two copies of its operand
      bz_mul u_sq_re (
          .clk  (clk),
          .mul_a(mi_sel[MW-1:0]),
          .mul_b(mi_sel[MW-1:0]),
          .mul_p(sq_re_q)
      );

      bz_mul u_sq_im (
          .clk  (clk),
          .mul_a(mi_sel[2*MW-1:MW]),
          .mul_b(mi_sel[2*MW-1:MW]),
          .mul_p(sq_im_q)
      );

      always @(posedge clk) begin
        sum_q <= {1'b0, sq_re_q} + {1'b0, sq_im_q} + {{(PW + 1 - 12) {1'b0}}, BZ_SOL_HALF12};
      end

      always @(posedge clk) begin
        msq_q <= sol_usat17({{(48 - (PW + 1 - BZ_L_FRAC)) {1'b0}}, sum_q[PW:BZ_L_FRAC]});
      end

      assign col_msq_pool[jj*DW+:DW] = msq_q;
    end
  endgenerate

  // Squares of L^-1 moved to stage 11 + c % 4, where their gamma products run
  // verilator lint_off UNUSEDSIGNAL  // gamma terms stop at the pivot column
  wire [BZ_NUSR*DW-1:0] col_msq_ph;
  // verilator lint_on UNUSEDSIGNAL

  generate
    for (c = 0; c < BZ_NUSR; c = c + 1) begin : g_gam
      if (c < COL) begin : g_msq
        bz_sol_hold #(
            .WIDTH(DW),
            .DEPTH(6)
        ) u_msq_dly (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(col_vld[5+c%NPH]),
            .hold_in(col_msq_pool[(c/NPH)*DW+:DW]),
            .hold_out(col_msq_ph[c*DW+:DW])
        );
      end else begin : g_nomsq
        assign col_msq_ph[c*DW+:DW] = {DW{1'b0}};
      end
    end
  endgenerate

  // Trailing updates of the factor and the forward substitution
  bz_sol_upd #(
      .COL(COL)
  ) u_upd (
      .clk(clk),
      .rst_n(rst_n),
      .upd_vld(col_vld),
      .upd_uu_s10(col_uu_s10),
      .upd_l_s10(col_lnew_s10),
      .upd_x_s10(col_xrow_s10),
      .upd_p_in(col_p_in),
      .upd_x_in(col_x_in),
      .upd_p_out(col_p_out),
      .upd_x_out(col_x_out)
  );

  // Gamma products a[COL][c] |Mi[COL][c]|^2, user c in phase c % 4 on
  // multiplier c / 4, operands registered in stage 11 + c % 4
  // verilator lint_off UNUSEDSIGNAL  // column 0 has no gamma products
  wire [ BZ_NUSR*DW-1:0] col_a_ph;
  wire [(NMSQ+1)*PW-1:0] col_tp;
  // verilator lint_on UNUSEDSIGNAL

  assign col_tp[NMSQ*PW+:PW] = {PW{1'b0}};

  generate
    for (c = 0; c < BZ_NUSR; c = c + 1) begin : g_aph
      if (c < COL && c % NPH != 0) begin : g_hold
        bz_sol_hold #(
            .WIDTH(DW),
            .DEPTH(c % NPH)
        ) u_a_hold (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(col_vld[11]),
            .hold_in(col_a_s11[c*DW+:DW]),
            .hold_out(col_a_ph[c*DW+:DW])
        );
      end else begin : g_direct
        assign col_a_ph[c*DW+:DW] = col_a_s11[c*DW+:DW];
      end
    end

    for (jj = 0; jj < NMSQ; jj = jj + 1) begin : g_tmul
      reg [DW-1:0] a_sel;
      reg [DW-1:0] m_sel;
      wire [PW-1:0] tp_q;
      integer ph;

      always @(*) begin
        a_sel = {DW{1'b0}};
        m_sel = {DW{1'b0}};
        for (ph = 0; ph < NPH; ph = ph + 1) begin
          if (jj * NPH + ph < COL) begin
            a_sel = a_sel | ({DW{col_vld[11+ph]}} & col_a_ph[(jj*NPH+ph)*DW+:DW]);
            m_sel = m_sel | ({DW{col_vld[11+ph]}} & col_msq_ph[(jj*NPH+ph)*DW+:DW]);
          end
        end
      end

      bz_mul u_tp (
          .clk  (clk),
          .mul_a({1'b0, a_sel}),
          .mul_b({1'b0, m_sel}),
          .mul_p(tp_q)
      );

      assign col_tp[jj*PW+:PW] = tp_q;
    end
  endgenerate

  // Gamma sums t[c] += a[COL][c] |Mi[COL][c]|^2, with |Mi[c][c]|^2 = 1.0.
  // The sum of user c leaves c % 4 stages late.
  generate
    for (c = 0; c < BZ_NUSR; c = c + 1) begin : g_tacc
      if (c < COL) begin : g_upd
        localparam integer PH = c % NPH;
        localparam integer OFS_IN = sol_t_offset(COL - 1, c);
        wire [TW-1:0] t_dly;
        reg  [TW-1:0] t_q;

        bz_sol_hold #(
            .WIDTH(TW),
            .DEPTH(13 + PH - OFS_IN)
        ) u_t_dly (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(col_vld[OFS_IN]),
            .hold_in(col_t_in[c*TW+:TW]),
            .hold_out(t_dly)
        );

        always @(posedge clk) begin
          t_q <= t_dly + {{(TW - PW) {1'b0}}, col_tp[(c/NPH)*PW+:PW]};
        end

        assign col_t_out[c*TW+:TW] = t_q;
      end else if (c == COL) begin : g_new
        wire [DW-1:0] a_out;

        bz_sol_hold #(
            .WIDTH(DW),
            .DEPTH(BZ_SOL_COL_LAT - 11)
        ) u_a_dly (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(col_vld[11]),
            .hold_in(col_a_s11[c*DW+:DW]),
            .hold_out(a_out)
        );

        assign col_t_out[c*TW+:TW] = {{(TW - DW - 12) {1'b0}}, a_out, BZ_SOL_HALF7};
      end else begin : g_none
        assign col_t_out[c*TW+:TW] = {TW{1'b0}};
      end
    end
  endgenerate

  // L and v gathered for the back substitution
  generate
    for (i = 1; i < BZ_NUSR; i = i + 1) begin : g_lout
      for (jj = 0; jj < i; jj = jj + 1) begin : g_lcol
        localparam integer LIJ = i * (i - 1) / 2 + jj;
        if (jj < COL) begin : g_old
          bz_sol_hold #(
              .WIDTH(BZ_CPLX_W),
              .DEPTH(BZ_SOL_COL_LAT)
          ) u_l_dly (
              .clk(clk),
              .rst_n(rst_n),
              .hold_in_valid(col_vld[0]),
              .hold_in(col_l_in[LIJ*BZ_CPLX_W+:BZ_CPLX_W]),
              .hold_out(col_l_out[LIJ*BZ_CPLX_W+:BZ_CPLX_W])
          );
        end else if (jj == COL) begin : g_new
          bz_sol_hold #(
              .WIDTH(BZ_CPLX_W),
              .DEPTH(BZ_SOL_COL_LAT - 10)
          ) u_l_dly (
              .clk(clk),
              .rst_n(rst_n),
              .hold_in_valid(col_vld[10]),
              .hold_in(col_lnew_s10[i*BZ_CPLX_W+:BZ_CPLX_W]),
              .hold_out(col_l_out[LIJ*BZ_CPLX_W+:BZ_CPLX_W])
          );
        end else begin : g_none
          assign col_l_out[LIJ*BZ_CPLX_W+:BZ_CPLX_W] = {BZ_CPLX_W{1'b0}};
        end
      end
    end

    for (i = 0; i < BZ_NUSR; i = i + 1) begin : g_vout
      if (i < COL) begin : g_old
        bz_sol_hold #(
            .WIDTH(BZ_CPLX_W),
            .DEPTH(BZ_SOL_COL_LAT)
        ) u_v_dly (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(col_vld[0]),
            .hold_in(col_v_in[i*BZ_CPLX_W+:BZ_CPLX_W]),
            .hold_out(col_v_out[i*BZ_CPLX_W+:BZ_CPLX_W])
        );
      end else if (i == COL) begin : g_new
        bz_sol_hold #(
            .WIDTH(BZ_CPLX_W),
            .DEPTH(BZ_SOL_COL_LAT - 12)
        ) u_v_dly (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(col_vld[12]),
            .hold_in(col_v_s12),
            .hold_out(col_v_out[i*BZ_CPLX_W+:BZ_CPLX_W])
        );
      end else begin : g_none
        assign col_v_out[i*BZ_CPLX_W+:BZ_CPLX_W] = {BZ_CPLX_W{1'b0}};
      end
    end
  endgenerate

endmodule
