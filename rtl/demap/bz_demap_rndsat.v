// Signed round half up by a signed shift, then saturation: sat(rnd(x, f), OW)
module bz_demap_rndsat #(
    parameter integer IW = 35,
    parameter integer OW = 20,
    parameter integer SW = 10
) (
    input  wire signed [IW-1:0] rs_in,
    input  wire signed [SW-1:0] rs_shift,
    output reg signed  [OW-1:0] rs_out
);

  localparam integer WIDE_W = IW + OW;
  localparam integer ROUND_W = (IW + 1 > OW) ? IW + 1 : OW;
  localparam signed [SW-1:0] IN_WIDTH = IW[SW-1:0];
  localparam signed [SW-1:0] NO_SHIFT = {SW{1'b0}};

  wire rs_sign = rs_in[IW-1];
  wire [OW-1:0] rs_max = {1'b0, {(OW - 1) {1'b1}}};
  wire [OW-1:0] rs_min = {1'b1, {(OW - 1) {1'b0}}};

  // Right shifts past the input width only leave the sign, which rounds to 0
  wire [SW-1:0] rs_right_amt = (rs_shift > IN_WIDTH) ? IN_WIDTH : rs_shift;
  wire signed [IW-1:0] rs_floor = rs_in >>> (rs_right_amt - 1'b1);
  /* verilator lint_off UNUSEDSIGNAL */  // the sum's LSB is the rounding remainder
  wire signed [IW:0] rs_round_sum = {rs_floor[IW-1], rs_floor} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] rs_round = {
    {(ROUND_W - IW + 1) {rs_round_sum[IW]}}, rs_round_sum[IW-1:1]
  };
  wire rs_round_fits = (&rs_round[ROUND_W-1:OW-1]) | (~|rs_round[ROUND_W-1:OW-1]);

  // A non-zero input shifted left by OW or more bits always saturates
  wire [SW-1:0] rs_left_amt = -rs_shift;
  wire signed [WIDE_W-1:0] rs_wide = {{OW{rs_sign}}, rs_in};
  wire signed [WIDE_W-1:0] rs_left = rs_wide <<< rs_left_amt;
  wire rs_left_fits = (&rs_left[WIDE_W-1:OW-1]) | (~|rs_left[WIDE_W-1:OW-1]);
  wire rs_left_big = (rs_left_amt >= OW[SW-1:0]);
  wire rs_zero = ~|rs_in;

  always @(*) begin
    if (rs_shift > NO_SHIFT) begin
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
