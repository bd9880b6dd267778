// Signed product A B in a pipeline stage of its own, with operand registers
// of its own. The keep stops synthesis from joining these registers with
// equal ones of other products, which would give their bits a fan-out of
// several multipliers.
module bz_mul #(
    parameter integer A_W = 18,
    parameter integer B_W = 18
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] mul_a,
    input  wire signed [    B_W-1:0] mul_b,
    output reg signed  [A_W+B_W-1:0] mul_p
);

  (* keep *) reg signed [A_W-1:0] mul_a_q;
  (* keep *) reg signed [B_W-1:0] mul_b_q;

  always @(posedge clk) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
  end

  always @(posedge clk) begin
    mul_p <= mul_a_q * mul_b_q;
  end

endmodule
