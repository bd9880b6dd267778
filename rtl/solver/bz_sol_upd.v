// Trailing updates of one LDL column. The factor sums P[i][jj] take
// uu[i][COL] conj(l[jj][COL]) and the forward-substitution sums X[i][c] take
// l[i][COL] x[COL][c], each job on a complex multiplier shared over four
// phases in the order that sol_slot gives. An entry arrives at the offset the
// previous column gave it and leaves at its own offset after BZ_SOL_COL_LAT.
module bz_sol_upd (
    clk,
    rst_n,
    upd_vld,
    upd_uu_s10,
    upd_l_s10,
    upd_x_s10,
    upd_p_in,
    upd_x_in,
    upd_p_out,
    upd_x_out
);
  parameter integer COL = 0;

  `include "bz_defs.vh"
  `include "bz_solver.vh"
  `include "bz_sol_func.vh"

  localparam integer ACC_W = BZ_SOL_ACC_W;
  localparam integer CACC_W = BZ_SOL_CACC_W;
  localparam integer DT_W = ACC_W - BZ_L_FRAC;
  localparam integer PW = BZ_SOL_PROD_W;
  localparam integer MW = BZ_MANT_W;
  localparam integer NPH = 4;
  localparam integer NCM = sol_ncm(COL);

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL  // finished entries are not passed on
  input wire [BZ_SOL_COL_LAT:0] upd_vld;
  input wire [BZ_NUSR*BZ_CPLX_W-1:0] upd_uu_s10;
  input wire [BZ_NUSR*BZ_CPLX_W-1:0] upd_l_s10;
  input wire [BZ_SOL_NRHS*BZ_CPLX_W-1:0] upd_x_s10;
  input wire [BZ_SOL_P_W-1:0] upd_p_in;
  input wire [BZ_SOL_X_W-1:0] upd_x_in;
  // verilator lint_on UNUSEDSIGNAL
  output wire [BZ_SOL_P_W-1:0] upd_p_out;
  output wire [BZ_SOL_X_W-1:0] upd_x_out;

  genvar i;
  genvar jj;
  genvar c;

  // Operands of the four update phases, stages 10 to 13
  // verilator lint_off UNUSEDSIGNAL  // late phases and column 7 use few taps
  wire [NPH*BZ_NUSR*BZ_CPLX_W-1:0] upd_uu_tap;
  wire [NPH*BZ_NUSR*BZ_CPLX_W-1:0] upd_l_tap;
  wire [NPH*BZ_SOL_NRHS*BZ_CPLX_W-1:0] upd_x_tap;
  wire [NPH-1:0] upd_phase_sel = upd_vld[13:10];
  // verilator lint_on UNUSEDSIGNAL

  assign upd_uu_tap[0+:BZ_NUSR*BZ_CPLX_W] = upd_uu_s10;
  assign upd_l_tap[0+:BZ_NUSR*BZ_CPLX_W] = upd_l_s10;
  assign upd_x_tap[0+:BZ_SOL_NRHS*BZ_CPLX_W] = upd_x_s10;

  // Phases 1 to 3 read one copy held from stage 10
  wire [2*BZ_NUSR*BZ_CPLX_W+BZ_SOL_NRHS*BZ_CPLX_W-1:0] upd_tap_held;

  bz_sol_hold #(
      .WIDTH(2 * BZ_NUSR * BZ_CPLX_W + BZ_SOL_NRHS * BZ_CPLX_W),
      .DEPTH(1)
  ) u_tap (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(upd_vld[10]),
      .hold_in({upd_x_s10, upd_l_s10, upd_uu_s10}),
      .hold_out(upd_tap_held)
  );

  generate
    for (c = 1; c < NPH; c = c + 1) begin : g_tap
      assign {
        upd_x_tap[c*BZ_SOL_NRHS*BZ_CPLX_W+:BZ_SOL_NRHS*BZ_CPLX_W],
        upd_l_tap[c*BZ_NUSR*BZ_CPLX_W+:BZ_NUSR*BZ_CPLX_W],
        upd_uu_tap[c*BZ_NUSR*BZ_CPLX_W+:BZ_NUSR*BZ_CPLX_W]
      } = upd_tap_held;
    end
  endgenerate

  // Shared complex multipliers. Subcarriers are at least four cycles apart,
  // so exactly one phase is live in any cycle and its valid selects the
  // operands, which get a register of their own ahead of the products.
  // Factor jobs form a conj(b) and substitution jobs a b, both from the same
  // four products.
  // verilator lint_off UNUSEDSIGNAL  // the spare entry keeps column 7 legal
  wire [(NCM+1)*4*PW-1:0] upd_cm_prod;
  // verilator lint_on UNUSEDSIGNAL

  assign upd_cm_prod[NCM*4*PW+:4*PW] = {4 * PW{1'b0}};

  generate
    for (jj = 0; jj < NCM; jj = jj + 1) begin : g_cm
      wire [NPH*2*BZ_CPLX_W-1:0] opnd;
      reg [BZ_CPLX_W-1:0] a_sel;
      reg [BZ_CPLX_W-1:0] b_sel;
      wire signed [PW-1:0] rr_q;
      wire signed [PW-1:0] ii_q;
      wire signed [PW-1:0] ri_q;
      wire signed [PW-1:0] ir_q;
      integer ph;

      for (c = 0; c < NPH; c = c + 1) begin : g_phase
        localparam integer JOB = sol_job(COL, c * NCM + jj);
        localparam integer KIND = JOB / 256;
        localparam integer ROW = (JOB / 16) % 16;
        localparam integer IDX = JOB % 16;
        if (JOB < 0) begin : g_idle
          assign opnd[c*2*BZ_CPLX_W+:2*BZ_CPLX_W] = {2 * BZ_CPLX_W{1'b0}};
        end else if (KIND == BZ_SOL_KIND_P) begin : g_fac
          assign opnd[c*2*BZ_CPLX_W+:2*BZ_CPLX_W] = {
            upd_l_tap[(c*BZ_NUSR+IDX)*BZ_CPLX_W+:BZ_CPLX_W],
            upd_uu_tap[(c*BZ_NUSR+ROW)*BZ_CPLX_W+:BZ_CPLX_W]
          };
        end else begin : g_sub
          assign opnd[c*2*BZ_CPLX_W+:2*BZ_CPLX_W] = {
            upd_x_tap[(c*BZ_SOL_NRHS+IDX)*BZ_CPLX_W+:BZ_CPLX_W],
            upd_l_tap[(c*BZ_NUSR+ROW)*BZ_CPLX_W+:BZ_CPLX_W]
          };
        end
      end

      always @(*) begin
        a_sel = {BZ_CPLX_W{1'b0}};
        b_sel = {BZ_CPLX_W{1'b0}};
        for (ph = 0; ph < NPH; ph = ph + 1) begin
          a_sel = a_sel | ({BZ_CPLX_W{upd_phase_sel[ph]}} & opnd[ph*2*BZ_CPLX_W+:BZ_CPLX_W]);
          b_sel = b_sel | ({BZ_CPLX_W{upd_phase_sel[ph]}} & opnd[ph*2*BZ_CPLX_W+BZ_CPLX_W+:BZ_CPLX_W]);
        end
      end

      bz_cmul u_cm (
          .clk(clk),
          .cmul_a(a_sel),
          .cmul_b(b_sel),
          .cmul_rr(rr_q),
          .cmul_ii(ii_q),
          .cmul_ri(ri_q),
          .cmul_ir(ir_q)
      );

      assign upd_cm_prod[jj*4*PW+:4*PW] = {ir_q, ri_q, ii_q, rr_q};
    end
  endgenerate

  // Trailing factor update P[i][jj] -= uu[i][COL] conj(l[jj][COL]). An entry
  // arrives at the offset the previous column gave it and leaves at its own.
  generate
    for (i = 0; i < BZ_NUSR; i = i + 1) begin : g_prow
      for (jj = 0; jj <= i; jj = jj + 1) begin : g_pcol
        localparam integer PIJ = i * (i + 1) / 2 + jj;
        if (jj > COL) begin : g_upd
          localparam integer JOB = sol_slot(COL, BZ_SOL_KIND_P, i, jj);
          localparam integer CM = JOB % NCM;
          localparam integer PH = JOB / NCM;
          localparam integer PH_IN = sol_offset(COL - 1, BZ_SOL_KIND_P, i, jj);
          localparam integer ALIGN = BZ_SOL_COL_LAT + sol_offset(
              COL, BZ_SOL_KIND_P, i, jj
          ) - 13 - PH;
          // verilator lint_off UNUSEDSIGNAL  // the diagonal sum is real
          wire [CACC_W-1:0] p_dly;
          // verilator lint_on UNUSEDSIGNAL
          wire [4*PW-1:0] prod = upd_cm_prod[CM*4*PW+:4*PW];
          wire signed [ACC_W-1:0] rr_ext = {{(ACC_W - PW) {prod[PW-1]}}, prod[PW-1:0]};
          wire signed [ACC_W-1:0] ii_ext = {{(ACC_W - PW) {prod[2*PW-1]}}, prod[2*PW-1:PW]};
          reg signed [ACC_W-1:0] re_q;

          bz_sol_hold #(
              .WIDTH  (CACC_W),
              .DEPTH  (12 + PH - PH_IN),
              .OUT_REG(1)
          ) u_p_dly (
              .clk(clk),
              .rst_n(rst_n),
              .hold_in_valid(upd_vld[PH_IN]),
              .hold_in(upd_p_in[PIJ*CACC_W+:CACC_W]),
              .hold_out(p_dly)
          );

          always @(posedge clk) begin
            re_q <= $signed(p_dly[ACC_W-1:0]) - rr_ext - ii_ext;
          end

          if (jj < i) begin : g_off
            wire signed [ACC_W-1:0] ri_ext = {{(ACC_W - PW) {prod[3*PW-1]}}, prod[3*PW-1:2*PW]};
            wire signed [ACC_W-1:0] ir_ext = {{(ACC_W - PW) {prod[4*PW-1]}}, prod[4*PW-1:3*PW]};
            reg signed  [ACC_W-1:0] im_q;

            always @(posedge clk) begin
              im_q <= $signed(p_dly[CACC_W-1:ACC_W]) - ir_ext + ri_ext;
            end

            bz_sol_delay #(
                .WIDTH(CACC_W),
                .DEPTH(ALIGN)
            ) u_align (
                .clk(clk),
                .dly_in({im_q, re_q}),
                .dly_out(upd_p_out[PIJ*CACC_W+:CACC_W])
            );
          end else begin : g_diag
            assign upd_p_out[PIJ*CACC_W+ACC_W+:ACC_W] = {ACC_W{1'b0}};

            bz_sol_delay #(
                .WIDTH(ACC_W),
                .DEPTH(ALIGN)
            ) u_align (
                .clk(clk),
                .dly_in(re_q),
                .dly_out(upd_p_out[PIJ*CACC_W+:ACC_W])
            );
          end
        end else begin : g_done
          assign upd_p_out[PIJ*CACC_W+:CACC_W] = {CACC_W{1'b0}};
        end
      end
    end
  endgenerate

  // Forward substitution update X[i][c] -= l[i][COL] x[COL][c], and the new
  // column COL of L^-1, which starts from x[COL][COL] = 1.0
  generate
    for (i = 0; i < BZ_NUSR; i = i + 1) begin : g_xupd
      for (c = 0; c < BZ_SOL_NRHS; c = c + 1) begin : g_rhs
        localparam integer XIC = i * BZ_SOL_NRHS + c;
        if (i > COL && (c < COL || c == BZ_SOL_RHS_R)) begin : g_upd
          localparam integer JOB = sol_slot(COL, BZ_SOL_KIND_X, i, c);
          localparam integer CM = JOB % NCM;
          localparam integer PH = JOB / NCM;
          localparam integer PH_IN = sol_offset(COL - 1, BZ_SOL_KIND_X, i, c);
          localparam integer ALIGN = BZ_SOL_COL_LAT + sol_offset(
              COL, BZ_SOL_KIND_X, i, c
          ) - 13 - PH;
          wire [CACC_W-1:0] x_dly;
          wire [4*PW-1:0] prod = upd_cm_prod[CM*4*PW+:4*PW];
          wire signed [ACC_W-1:0] rr_ext = {{(ACC_W - PW) {prod[PW-1]}}, prod[PW-1:0]};
          wire signed [ACC_W-1:0] ii_ext = {{(ACC_W - PW) {prod[2*PW-1]}}, prod[2*PW-1:PW]};
          wire signed [ACC_W-1:0] ri_ext = {{(ACC_W - PW) {prod[3*PW-1]}}, prod[3*PW-1:2*PW]};
          wire signed [ACC_W-1:0] ir_ext = {{(ACC_W - PW) {prod[4*PW-1]}}, prod[4*PW-1:3*PW]};
          reg signed [ACC_W-1:0] re_q;
          reg signed [ACC_W-1:0] im_q;

          bz_sol_hold #(
              .WIDTH  (CACC_W),
              .DEPTH  (12 + PH - PH_IN),
              .OUT_REG(1)
          ) u_x_dly (
              .clk(clk),
              .rst_n(rst_n),
              .hold_in_valid(upd_vld[PH_IN]),
              .hold_in(upd_x_in[XIC*CACC_W+:CACC_W]),
              .hold_out(x_dly)
          );

          always @(posedge clk) begin
            re_q <= $signed(x_dly[ACC_W-1:0]) - rr_ext + ii_ext;
            im_q <= $signed(x_dly[CACC_W-1:ACC_W]) - ri_ext - ir_ext;
          end

          bz_sol_delay #(
              .WIDTH(CACC_W),
              .DEPTH(ALIGN)
          ) u_align (
              .clk(clk),
              .dly_in({im_q, re_q}),
              .dly_out(upd_x_out[XIC*CACC_W+:CACC_W])
          );
        end else if (i > COL && c == COL) begin : g_new
          wire [BZ_CPLX_W-1:0] l_last = upd_l_tap[((BZ_SOL_COL_LAT-11)*BZ_NUSR+i)*BZ_CPLX_W+:BZ_CPLX_W];
          reg [MW:0] neg_re_q;
          reg [MW:0] neg_im_q;

          always @(posedge clk) begin
            neg_re_q <= {(MW + 1) {1'b0}} - {l_last[MW-1], l_last[MW-1:0]};
            neg_im_q <= {(MW + 1) {1'b0}} - {l_last[2*MW-1], l_last[2*MW-1:MW]};
          end

          assign upd_x_out[XIC*CACC_W+:CACC_W] = {
            {(DT_W - MW - 1) {neg_im_q[MW]}},
            neg_im_q,
            BZ_SOL_HALF12,
            {(DT_W - MW - 1) {neg_re_q[MW]}},
            neg_re_q,
            BZ_SOL_HALF12
          };
        end else begin : g_none
          assign upd_x_out[XIC*CACC_W+:CACC_W] = {CACC_W{1'b0}};
        end
      end
    end
  endgenerate

endmodule
