// The four partial products of a complex product A B, each on a bz_mul of
// its own, two cycles from operands to products. Callers combine them with
// the signs they need (A B or A conj(B)), so the products are not summed here.
module bz_cmul #(
    parameter integer A_W = 18,
    parameter integer B_W = 18
) (
    input  wire                      clk,
    input  wire        [  2*A_W-1:0] cmul_a,
    input  wire        [  2*B_W-1:0] cmul_b,
    output wire signed [A_W+B_W-1:0] cmul_rr,
    output wire signed [A_W+B_W-1:0] cmul_ii,
    output wire signed [A_W+B_W-1:0] cmul_ri,
    output wire signed [A_W+B_W-1:0] cmul_ir
);

  // Operand fields, {Im, Re}
  wire signed [A_W-1:0] cmul_a_re = cmul_a[A_W-1:0];
  wire signed [A_W-1:0] cmul_a_im = cmul_a[2*A_W-1:A_W];
  wire signed [B_W-1:0] cmul_b_re = cmul_b[B_W-1:0];
  wire signed [B_W-1:0] cmul_b_im = cmul_b[2*B_W-1:B_W];

  bz_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_rr (
      .clk  (clk),
      .mul_a(cmul_a_re),
      .mul_b(cmul_b_re),
      .mul_p(cmul_rr)
  );

  bz_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_ii (
      .clk  (clk),
      .mul_a(cmul_a_im),
      .mul_b(cmul_b_im),
      .mul_p(cmul_ii)
  );

  bz_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_ri (
      .clk  (clk),
      .mul_a(cmul_a_re),
      .mul_b(cmul_b_im),
      .mul_p(cmul_ri)
  );

  bz_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_ir (
      .clk  (clk),
      .mul_a(cmul_a_im),
      .mul_b(cmul_b_re),
      .mul_p(cmul_ir)
  );

endmodule
