// One lane of the pilot product y conj(X), rounded and saturated to Q16.1.
// The sample is taken with lane_load, the table word arrives a cycle later
// from the table's output register, and the stored word leaves four cycles
// after that. Each of the four products has operand registers of its own.
module bz_ce_in_lane (
    clk,
    lane_load,
    lane_sample,
    lane_table,
    lane_word
);

  `include "bz_ce_defs.vh"

  localparam integer LANE_PROD_W = CE_PIL_W + CE_ZC_W;
  localparam integer LANE_SUM_W = LANE_PROD_W + 1;
  localparam integer LANE_SHIFT = CE_ZC_FRAC - 1;
  localparam integer LANE_RND_W = LANE_SUM_W - LANE_SHIFT;
  localparam integer LANE_EXT_W = LANE_RND_W - CE_PIL_PROD_W + 1;
  localparam signed [LANE_SUM_W-1:0] LANE_HALF = {
    {(LANE_SUM_W - LANE_SHIFT) {1'b0}}, 1'b1, {(LANE_SHIFT - 1) {1'b0}}
  };
  localparam signed [LANE_RND_W-1:0] LANE_MAX = {{LANE_EXT_W{1'b0}}, {(CE_PIL_PROD_W - 1) {1'b1}}};
  localparam signed [LANE_RND_W-1:0] LANE_MIN = {{LANE_EXT_W{1'b1}}, {(CE_PIL_PROD_W - 1) {1'b0}}};

  input wire clk;
  input wire lane_load;
  input wire [CE_LANE_W-1:0] lane_sample;
  input wire [2*CE_ZC_W-1:0] lane_table;
  output wire [CE_PIL_WORD_W-1:0] lane_word;

  reg signed [CE_PIL_W-1:0] lane_yr_s1;
  reg signed [CE_PIL_W-1:0] lane_yi_s1;

  // Operand registers, one pair per product
  (* keep *) reg signed [CE_PIL_W-1:0] lane_rc_y_s2;
  (* keep *) reg signed [CE_ZC_W-1:0] lane_rc_t_s2;
  (* keep *) reg signed [CE_PIL_W-1:0] lane_is_y_s2;
  (* keep *) reg signed [CE_ZC_W-1:0] lane_is_t_s2;
  (* keep *) reg signed [CE_PIL_W-1:0] lane_rs_y_s2;
  (* keep *) reg signed [CE_ZC_W-1:0] lane_rs_t_s2;
  (* keep *) reg signed [CE_PIL_W-1:0] lane_ic_y_s2;
  (* keep *) reg signed [CE_ZC_W-1:0] lane_ic_t_s2;

  reg signed [LANE_PROD_W-1:0] lane_rc_s3;
  reg signed [LANE_PROD_W-1:0] lane_is_s3;
  reg signed [LANE_PROD_W-1:0] lane_rs_s3;
  reg signed [LANE_PROD_W-1:0] lane_ic_s3;
  // The rounded-off bits are not used
  // verilator lint_off UNUSEDSIGNAL
  reg signed [LANE_SUM_W-1:0] lane_re_s4;
  reg signed [LANE_SUM_W-1:0] lane_im_s4;
  // verilator lint_on UNUSEDSIGNAL
  reg [CE_PIL_PROD_W-1:0] lane_re_s5;
  reg [CE_PIL_PROD_W-1:0] lane_im_s5;

  wire signed [CE_ZC_W-1:0] lane_cos;
  wire signed [CE_ZC_W-1:0] lane_sin;
  wire signed [LANE_RND_W-1:0] lane_re_rnd;
  wire signed [LANE_RND_W-1:0] lane_im_rnd;

  assign lane_cos = lane_table[CE_ZC_W-1:0];
  assign lane_sin = lane_table[2*CE_ZC_W-1:CE_ZC_W];

  // Sample
  always @(posedge clk) begin
    if (lane_load) begin
      lane_yr_s1 <= lane_sample[CE_PIL_W-1:0];
      lane_yi_s1 <= lane_sample[2*CE_PIL_W-1:CE_PIL_W];
    end
  end

  // Operands
  always @(posedge clk) begin
    lane_rc_y_s2 <= lane_yr_s1;
    lane_rc_t_s2 <= lane_cos;
    lane_is_y_s2 <= lane_yi_s1;
    lane_is_t_s2 <= lane_sin;
    lane_rs_y_s2 <= lane_yr_s1;
    lane_rs_t_s2 <= lane_sin;
    lane_ic_y_s2 <= lane_yi_s1;
    lane_ic_t_s2 <= lane_cos;
  end

  // Products
  always @(posedge clk) begin
    lane_rc_s3 <= lane_rc_y_s2 * lane_rc_t_s2;
    lane_is_s3 <= lane_is_y_s2 * lane_is_t_s2;
    lane_rs_s3 <= lane_rs_y_s2 * lane_rs_t_s2;
    lane_ic_s3 <= lane_ic_y_s2 * lane_ic_t_s2;
  end

  // Sums with the rounding half
  always @(posedge clk) begin
    lane_re_s4 <= lane_rc_s3 - lane_is_s3 + LANE_HALF;
    lane_im_s4 <= lane_rs_s3 + lane_ic_s3 + LANE_HALF;
  end

  // Shift and saturate
  assign lane_re_rnd = lane_re_s4[LANE_SUM_W-1:LANE_SHIFT];
  assign lane_im_rnd = lane_im_s4[LANE_SUM_W-1:LANE_SHIFT];

  always @(posedge clk) begin
    if (lane_re_rnd > LANE_MAX) begin
      lane_re_s5 <= LANE_MAX[CE_PIL_PROD_W-1:0];
    end else if (lane_re_rnd < LANE_MIN) begin
      lane_re_s5 <= LANE_MIN[CE_PIL_PROD_W-1:0];
    end else begin
      lane_re_s5 <= lane_re_rnd[CE_PIL_PROD_W-1:0];
    end

    if (lane_im_rnd > LANE_MAX) begin
      lane_im_s5 <= LANE_MAX[CE_PIL_PROD_W-1:0];
    end else if (lane_im_rnd < LANE_MIN) begin
      lane_im_s5 <= LANE_MIN[CE_PIL_PROD_W-1:0];
    end else begin
      lane_im_s5 <= lane_im_rnd[CE_PIL_PROD_W-1:0];
    end
  end

  assign lane_word = {lane_im_s5, lane_re_s5};

endmodule
