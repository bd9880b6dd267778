// Round half up by a variable shift of 1 or more, then saturate. Two stages:
// the shift by f-1 first, then the increment and the final halving.
// With LSH the shift is signed, and a negative f-1 shifts left by 1-f, so
// that the halving leaves the exact product by 2^-f. IN_W must then hold
// the input shifted left.
module bz_sol_shrnd #(
    parameter integer IN_W  = 36,
    parameter integer OUT_W = 18,
    parameter integer USAT  = 0,
    parameter integer SH_W  = 5,
    parameter integer LSH   = 0
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] shr_in,
    input  wire [ SH_W-1:0] shr_shm1,
    output reg  [OUT_W-1:0] shr_out
);

  reg signed [IN_W-1:0] shr_part_s1;
  // verilator lint_off UNUSEDSIGNAL  // the halving drops bit 0
  wire [IN_W:0] shr_inc;
  // verilator lint_on UNUSEDSIGNAL
  wire [IN_W-1:0] shr_half;
  wire shr_over;
  wire shr_under;

  wire shr_left = (LSH != 0) && shr_shm1[SH_W-1];
  wire [SH_W-1:0] shr_lsh = {SH_W{1'b0}} - shr_shm1;

  always @(posedge clk) begin
    if (shr_left) begin
      shr_part_s1 <= shr_in << shr_lsh;
    end else begin
      shr_part_s1 <= $signed(shr_in) >>> shr_shm1;
    end
  end

  assign shr_inc  = {shr_part_s1[IN_W-1], shr_part_s1} + {{IN_W{1'b0}}, 1'b1};
  assign shr_half = shr_inc[IN_W:1];

  generate
    if (USAT != 0) begin : g_usat
      assign shr_under = shr_half[IN_W-1];
      assign shr_over  = !shr_half[IN_W-1] && (|shr_half[IN_W-2:OUT_W]);
    end else begin : g_sat
      assign shr_under = shr_half[IN_W-1] && !(&shr_half[IN_W-2:OUT_W-1]);
      assign shr_over  = !shr_half[IN_W-1] && (|shr_half[IN_W-2:OUT_W-1]);
    end
  endgenerate

  always @(posedge clk) begin
    if (shr_over) begin
      shr_out <= (USAT != 0) ? {OUT_W{1'b1}} : {1'b0, {(OUT_W - 1) {1'b1}}};
    end else if (shr_under) begin
      shr_out <= (USAT != 0) ? {OUT_W{1'b0}} : {1'b1, {(OUT_W - 1) {1'b0}}};
    end else begin
      shr_out <= shr_half[OUT_W-1:0];
    end
  end

endmodule
