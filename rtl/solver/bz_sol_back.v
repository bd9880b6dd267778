// Back substitution L^H e = v, from user 7 down to user 0. Each user takes
// three stages (round and operand select, products, subtract), so e[m] is
// ready at stage 3 (7 - m) + 1 and every e is held until BZ_SOL_BACK_LAT.
// Users m and m - 1 form their products three cycles apart and share one set
// of multipliers. The gamma sums are rounded here and travel alongside.
module bz_sol_back (
    clk,
    rst_n,
    bk_valid_s0,
    bk_l_s0,
    bk_v_s0,
    bk_t_s0,
    bk_e_out,
    bk_t_out
);
  `include "bz_defs.vh"
  `include "bz_solver.vh"
  `include "bz_sol_func.vh"

  localparam integer ACC_W = BZ_SOL_ACC_W;
  localparam integer CACC_W = BZ_SOL_CACC_W;
  localparam integer DT_W = ACC_W - BZ_L_FRAC;
  localparam integer PW = BZ_SOL_PROD_W;
  localparam integer MW = BZ_MANT_W;
  localparam integer TW = BZ_SOL_TACC_W;
  localparam integer STEP = 3;
  localparam integer T_SHIFT = 7;

  input wire clk;
  input wire rst_n;
  input wire bk_valid_s0;
  input wire [BZ_SOL_L_W-1:0] bk_l_s0;
  input wire [BZ_Z_W-1:0] bk_v_s0;
  // verilator lint_off UNUSEDSIGNAL  // low bits are rounded away
  input wire [BZ_SOL_T_W-1:0] bk_t_s0;
  // verilator lint_on UNUSEDSIGNAL
  output wire [BZ_Z_W-1:0] bk_e_out;
  output wire [BZ_NUSR*BZ_T_W-1:0] bk_t_out;

  genvar m;
  genvar i;

  // Valid of stages 0 to BZ_SOL_BACK_LAT - 1
  reg  [BZ_SOL_BACK_LAT-1:1] bk_vld_q;
  wire [BZ_SOL_BACK_LAT-1:0] bk_vld = {bk_vld_q, bk_valid_s0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_vld_q <= {(BZ_SOL_BACK_LAT - 1) {1'b0}};
    end else begin
      bk_vld_q <= bk_vld[BZ_SOL_BACK_LAT-2:0];
    end
  end

  // E[i] = v[i] 2^12 + 2^11 at the input of the step of user m, with the
  // rounded e[m] and row m of L in the same stage
  // verilator lint_off UNUSEDSIGNAL  // rows at and below a step are done
  wire [BZ_NUSR*BZ_NUSR*CACC_W-1:0] bk_ebus;
  wire [BZ_NUSR*BZ_CPLX_W-1:0] bk_e_rnd;
  // verilator lint_on UNUSEDSIGNAL
  wire [BZ_SOL_L_W-1:0] bk_lrow;

  generate
    for (i = 0; i < BZ_NUSR; i = i + 1) begin : g_init
      wire [MW-1:0] v_re = bk_v_s0[i*BZ_CPLX_W+:MW];
      wire [MW-1:0] v_im = bk_v_s0[i*BZ_CPLX_W+MW+:MW];
      assign bk_ebus[((BZ_NUSR-1)*BZ_NUSR+i)*CACC_W+:CACC_W] = {
        {(DT_W - MW) {v_im[MW-1]}},
        v_im,
        BZ_SOL_HALF12,
        {(DT_W - MW) {v_re[MW-1]}},
        v_re,
        BZ_SOL_HALF12
      };
    end

    for (m = BZ_NUSR - 1; m >= 0; m = m - 1) begin : g_step
      localparam integer START = STEP * (BZ_NUSR - 1 - m);
      localparam integer EB = m * BZ_NUSR * CACC_W;
      wire [ACC_W-1:0] em_re = bk_ebus[EB+m*CACC_W+:ACC_W];
      wire [ACC_W-1:0] em_im = bk_ebus[EB+m*CACC_W+ACC_W+:ACC_W];
      wire [MW-1:0] e_re = sol_sat18({{(48 - DT_W) {em_re[ACC_W-1]}}, em_re[ACC_W-1:BZ_L_FRAC]});
      wire [MW-1:0] e_im = sol_sat18({{(48 - DT_W) {em_im[ACC_W-1]}}, em_im[ACC_W-1:BZ_L_FRAC]});
      reg [MW-1:0] e_re_s1;
      reg [MW-1:0] e_im_s1;

      always @(posedge clk) begin
        e_re_s1 <= e_re;
        e_im_s1 <= e_im;
      end

      assign bk_e_rnd[m*BZ_CPLX_W+:BZ_CPLX_W] = {e_im, e_re};

      if (m > 0) begin : g_hold
        bz_sol_hold #(
            .WIDTH(BZ_CPLX_W),
            .DEPTH(BZ_SOL_BACK_LAT - START - 1)
        ) u_e_hold (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(bk_vld[START+1]),
            .hold_in({e_im_s1, e_re_s1}),
            .hold_out(bk_e_out[m*BZ_CPLX_W+:BZ_CPLX_W])
        );

        localparam integer LB = m * (m - 1) / 2 * BZ_CPLX_W;

        if (START == 0) begin : g_l_now
          assign bk_lrow[LB+:m*BZ_CPLX_W] = bk_l_s0[LB+:m*BZ_CPLX_W];
        end else begin : g_l_hold
          bz_sol_hold #(
              .WIDTH(m * BZ_CPLX_W),
              .DEPTH(START)
          ) u_l_hold (
              .clk(clk),
              .rst_n(rst_n),
              .hold_in_valid(bk_valid_s0),
              .hold_in(bk_l_s0[LB+:m*BZ_CPLX_W]),
              .hold_out(bk_lrow[LB+:m*BZ_CPLX_W])
          );
        end
      end else begin : g_last
        assign bk_e_out[m*BZ_CPLX_W+:BZ_CPLX_W] = {e_im_s1, e_re_s1};
      end
    end
  endgenerate

  // Shared multipliers of users 2k + 1 and 2k, products of conj(l[m][i]) e[m].
  // The operands of the two users are selected into registers in the round
  // stage of each, three cycles apart.
  // verilator lint_off UNUSEDSIGNAL  // only i < m of step m exist
  wire [BZ_NUSR*BZ_NUSR*4*PW-1:0] bk_prod;
  // verilator lint_on UNUSEDSIGNAL

  generate
    for (m = BZ_NUSR - 1; m > 0; m = m - 2) begin : g_pair
      localparam integer SEL_STAGE = STEP * (BZ_NUSR - 1 - m);

      for (i = 0; i < m; i = i + 1) begin : g_cm
        wire [2*BZ_CPLX_W-1:0] opnd_a = {
          bk_e_rnd[m*BZ_CPLX_W+:BZ_CPLX_W], bk_lrow[(m*(m-1)/2+i)*BZ_CPLX_W+:BZ_CPLX_W]
        };
        wire [2*BZ_CPLX_W-1:0] opnd_b;
        wire [2*BZ_CPLX_W-1:0] opnd_sel;
        wire signed [PW-1:0] rr_q;
        wire signed [PW-1:0] ii_q;
        wire signed [PW-1:0] ri_q;
        wire signed [PW-1:0] ir_q;

        if (i < m - 1) begin : g_both
          assign opnd_b = {
            bk_e_rnd[(m-1)*BZ_CPLX_W+:BZ_CPLX_W], bk_lrow[((m-1)*(m-2)/2+i)*BZ_CPLX_W+:BZ_CPLX_W]
          };
        end else begin : g_one
          assign opnd_b = {2 * BZ_CPLX_W{1'b0}};
        end

        assign opnd_sel = bk_vld[SEL_STAGE] ? opnd_a : opnd_b;

        bz_cmul u_cm (
            .clk(clk),
            .cmul_a(opnd_sel[2*MW-1:0]),
            .cmul_b(opnd_sel[4*MW-1:2*MW]),
            .cmul_rr(rr_q),
            .cmul_ii(ii_q),
            .cmul_ri(ri_q),
            .cmul_ir(ir_q)
        );

        assign bk_prod[(m*BZ_NUSR+i)*4*PW+:4*PW] = {ir_q, ri_q, ii_q, rr_q};
        if (i < m - 1) begin : g_share
          assign bk_prod[((m-1)*BZ_NUSR+i)*4*PW+:4*PW] = {ir_q, ri_q, ii_q, rr_q};
        end
      end
    end
  endgenerate

  // E[i] -= conj(l[m][i]) e[m] for i < m
  generate
    for (m = BZ_NUSR - 1; m > 0; m = m - 1) begin : g_upd
      localparam integer START = STEP * (BZ_NUSR - 1 - m);
      localparam integer EB = m * BZ_NUSR * CACC_W;

      for (i = 0; i < m; i = i + 1) begin : g_row
        wire [4*PW-1:0] prod = bk_prod[(m*BZ_NUSR+i)*4*PW+:4*PW];
        wire signed [ACC_W-1:0] rr_ext = {{(ACC_W - PW) {prod[PW-1]}}, prod[PW-1:0]};
        wire signed [ACC_W-1:0] ii_ext = {{(ACC_W - PW) {prod[2*PW-1]}}, prod[2*PW-1:PW]};
        wire signed [ACC_W-1:0] ri_ext = {{(ACC_W - PW) {prod[3*PW-1]}}, prod[3*PW-1:2*PW]};
        wire signed [ACC_W-1:0] ir_ext = {{(ACC_W - PW) {prod[4*PW-1]}}, prod[4*PW-1:3*PW]};
        wire [CACC_W-1:0] acc_s2;
        reg signed [ACC_W-1:0] re_s3;
        reg signed [ACC_W-1:0] im_s3;

        bz_sol_hold #(
            .WIDTH(CACC_W),
            .DEPTH(2)
        ) u_acc_hold (
            .clk(clk),
            .rst_n(rst_n),
            .hold_in_valid(bk_vld[START]),
            .hold_in(bk_ebus[EB+i*CACC_W+:CACC_W]),
            .hold_out(acc_s2)
        );

        always @(posedge clk) begin
          re_s3 <= $signed(acc_s2[ACC_W-1:0]) - rr_ext - ii_ext;
          im_s3 <= $signed(acc_s2[CACC_W-1:ACC_W]) - ri_ext + ir_ext;
        end

        assign bk_ebus[((m-1)*BZ_NUSR+i)*CACC_W+:CACC_W] = {im_s3, re_s3};
      end

      for (i = m; i < BZ_NUSR; i = i + 1) begin : g_done
        assign bk_ebus[((m-1)*BZ_NUSR+i)*CACC_W+:CACC_W] = {CACC_W{1'b0}};
      end
    end
  endgenerate

  // t = usat(rnd(tacc, 7), 18), the offset is already in the sum. The sum
  // of user i comes from column 7 sol_t_offset stages late.
  generate
    for (i = 0; i < BZ_NUSR; i = i + 1) begin : g_t
      localparam integer OFS = sol_t_offset(BZ_NUSR - 1, i);
      wire [TW-T_SHIFT-1:0] tacc = bk_t_s0[i*TW+T_SHIFT+:TW-T_SHIFT];
      reg [BZ_T_W-1:0] t_q;

      always @(posedge clk) begin
        if (bk_vld[OFS]) begin
          t_q <= (|tacc[TW-T_SHIFT-1:BZ_T_W]) ? {BZ_T_W{1'b1}} : tacc[BZ_T_W-1:0];
        end
      end

      bz_sol_hold #(
          .WIDTH(BZ_T_W),
          .DEPTH(BZ_SOL_BACK_LAT - 1 - OFS)
      ) u_t_hold (
          .clk(clk),
          .rst_n(rst_n),
          .hold_in_valid(bk_vld[OFS+1]),
          .hold_in(t_q),
          .hold_out(bk_t_out[i*BZ_T_W+:BZ_T_W])
      );
    end
  endgenerate

endmodule
