// Signed round half up by a signed shift, then saturation: sat(rnd(x, f), OW).
// The caller decodes f a stage ahead into a direction and the two amounts.
module bz_demap_rndsat #(
    parameter integer IW = 35,
    parameter integer OW = 20,
    parameter integer SW = 10
) (
    input  wire signed [IW-1:0] rs_in,
    input  wire                 rs_right,
    input  wire        [SW-1:0] rs_floor_amt,
    input  wire        [SW-1:0] rs_left_amt,
    input  wire                 rs_left_big,
    output reg signed  [OW-1:0] rs_out
);

  localparam integer WIDE_W = IW + OW;
  localparam integer ROUND_W = (IW + 1 > OW) ? IW + 1 : OW;

  wire rs_sign = rs_in[IW-1];
  wire [OW-1:0] rs_max = {1'b0, {(OW - 1) {1'b1}}};
  wire [OW-1:0] rs_min = {1'b1, {(OW - 1) {1'b0}}};

  // Right shift by f - 1, then add the rounding half
  wire signed [IW-1:0] rs_floor = rs_in >>> rs_floor_amt;
  /* verilator lint_off UNUSEDSIGNAL */  // the sum's LSB is the rounding remainder
  wire signed [IW:0] rs_round_sum = {rs_floor[IW-1], rs_floor} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] rs_round = {
    {(ROUND_W - IW + 1) {rs_round_sum[IW]}}, rs_round_sum[IW-1:1]
  };
  wire rs_round_fits = (&rs_round[ROUND_W-1:OW-1]) | (~|rs_round[ROUND_W-1:OW-1]);

  // Left shift
  wire signed [WIDE_W-1:0] rs_wide = {{OW{rs_sign}}, rs_in};
  wire signed [WIDE_W-1:0] rs_left = rs_wide <<< rs_left_amt;
  wire rs_left_fits = (&rs_left[WIDE_W-1:OW-1]) | (~|rs_left[WIDE_W-1:OW-1]);
  wire rs_zero = ~|rs_in;

  always @(*) begin
    if (rs_right) begin
      rs_out = rs_round_fits ? rs_round[OW-1:0] : (rs_round[ROUND_W-1] ? rs_min : rs_max);
    end else if (rs_zero) begin
      rs_out = {OW{1'b0}};
    end else if (rs_left_big || !rs_left_fits) begin
      rs_out = rs_sign ? rs_min : rs_max;
    end else begin
      rs_out = rs_left[OW-1:0];
    end
  end

endmodule
