// Signed product of a transform sample and a twiddle, three registered steps:
// operands, two partial products over the halves of A, and the joined
// product. The halves keep each multiplier near 11 x 18 bits, because a whole
// 22 x 18 product and its final adder do not fit one cycle at the slow corner.
module bz_ce_mul (
    clk,
    mul_a,
    mul_b,
    mul_p
);
  parameter integer A_W = 22;
  parameter integer B_W = 18;

  localparam integer LOW_W = A_W / 2;
  localparam integer HIGH_W = A_W - LOW_W;
  localparam integer PH_W = HIGH_W + B_W;
  localparam integer PL_W = LOW_W + 1 + B_W;
  localparam integer P_W = A_W + B_W;

  input wire clk;
  input wire [A_W-1:0] mul_a;
  input wire [B_W-1:0] mul_b;
  output reg [P_W-1:0] mul_p;

  // Operand registers, never shared with another product
  (* keep *) reg signed [HIGH_W-1:0] mul_ah_s1;
  (* keep *) reg [LOW_W-1:0] mul_al_s1;
  (* keep *) reg signed [B_W-1:0] mul_bh_s1;
  (* keep *) reg signed [B_W-1:0] mul_bl_s1;

  always @(posedge clk) begin
    mul_ah_s1 <= mul_a[A_W-1:LOW_W];
    mul_al_s1 <= mul_a[LOW_W-1:0];
    mul_bh_s1 <= mul_b;
    mul_bl_s1 <= mul_b;
  end

  // Partial products
  reg signed  [PH_W-1:0] mul_ph_s2;
  reg signed  [PL_W-1:0] mul_pl_s2;

  wire signed [ LOW_W:0] mul_al_signed = {1'b0, mul_al_s1};

  always @(posedge clk) begin
    mul_ph_s2 <= mul_ah_s1 * mul_bh_s1;
    mul_pl_s2 <= mul_al_signed * mul_bl_s1;
  end

  // Join
  wire [P_W-1:0] mul_ph_ext = {mul_ph_s2, {LOW_W{1'b0}}};
  wire [P_W-1:0] mul_pl_ext = {{(P_W - PL_W) {mul_pl_s2[PL_W-1]}}, mul_pl_s2};

  always @(posedge clk) begin
    mul_p <= mul_ph_ext + mul_pl_ext;
  end

endmodule
