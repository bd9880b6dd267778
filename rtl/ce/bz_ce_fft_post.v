// Scale and twiddle between the butterfly pairs of the transform lane.
// The sum of a pair is halved with rounding (or only saturated), and a twiddle
// stage then multiplies by W_L^(n3 (n1 + 2 n2)) from the position in the
// frame, conjugated in the inverse lane. The four real products each take
// their own stage, and the exact complex sum is rounded once.
module bz_ce_fft_post (
    clk,
    rst_n,
    fft_post_cfg_halve,
    fft_post_cfg_log2q,
    fft_post_in_first,
    fft_post_in_data,
    fft_post_out_first,
    fft_post_out_data
);
  `include "bz_ce_defs.vh"
  parameter integer IN_W = CE_XF_W + 2;
  parameter integer HAS_TW = 1;
  parameter integer INVERSE = 0;

  localparam integer W = CE_XF_W;
  localparam integer TW_W = CE_ZC_W;
  localparam integer PROD_W = W + TW_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer RND_W = SUM_W - CE_TW_FRAC;
  localparam integer POS_W = CE_LOG2NMAX + 1;
  localparam integer LOG2Q_W = 3;
  localparam integer ADDR_W = CE_LOG2NMAX;
  localparam [POS_W-1:0] POS_IDLE = {POS_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire fft_post_cfg_halve;
  // Unread in the last post stage, which has no twiddle
  // verilator lint_off UNUSEDSIGNAL
  input wire [LOG2Q_W-1:0] fft_post_cfg_log2q;
  // verilator lint_on UNUSEDSIGNAL
  input wire fft_post_in_first;
  input wire [2*IN_W-1:0] fft_post_in_data;
  output wire fft_post_out_first;
  output wire [2*W-1:0] fft_post_out_data;

  // Scale: sat(rnd(x, 1), W) or sat(x, W)
  wire [2*W-1:0] fft_post_scaled;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_scale
      wire signed [IN_W:0] x = {fft_post_in_data[IN_W*part+IN_W-1], fft_post_in_data[IN_W*part+:IN_W]};
      wire signed [IN_W:0] rounded = x + {{IN_W{1'b0}}, 1'b1};
      wire signed [IN_W:0] value = fft_post_cfg_halve ? (rounded >>> 1) : x;
      wire [IN_W-W+1:0] top = value[IN_W:W-1];
      wire fits = (&top) || !(|top);
      assign fft_post_scaled[W*part+:W] = fits ? value[W-1:0] : {value[IN_W], {(W - 1) {~value[IN_W]}}};
    end
  endgenerate

  reg fft_post_first_s1;
  reg [2*W-1:0] fft_post_x_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_post_first_s1 <= 1'b0;
    end else begin
      fft_post_first_s1 <= fft_post_in_first;
    end
  end

  always @(posedge clk) begin
    fft_post_x_s1 <= fft_post_scaled;
  end

  generate
    if (HAS_TW == 0) begin : g_no_tw
      assign fft_post_out_first = fft_post_first_s1;
      assign fft_post_out_data  = fft_post_x_s1;

    end else begin : g_tw
      // Twiddle exponent n3 (n1 + 2 n2) from the position in the frame, with
      // n3 below L/4, n2 the L/4 bit and n1 the L/2 bit, then scaled to the
      // 256-entry table
      reg [POS_W-1:0] fft_post_pos_q;
      reg [ADDR_W-1:0] fft_post_exp;
      reg [ADDR_W-1:0] fft_post_addr_s1;

      wire [POS_W-1:0] fft_post_pos = fft_post_in_first ? {POS_W{1'b0}} : fft_post_pos_q;
      wire [ADDR_W-1:0] fft_post_n3_mask = ~({ADDR_W{1'b1}} << fft_post_cfg_log2q);
      wire [ADDR_W-1:0] fft_post_n3 = fft_post_pos[ADDR_W-1:0] & fft_post_n3_mask;
      wire [3:0] fft_post_n2_bit = {1'b0, fft_post_cfg_log2q};
      wire [3:0] fft_post_n1_bit = {1'b0, fft_post_cfg_log2q} + 4'd1;
      wire [15:0] fft_post_pos_ext = {{(16 - POS_W) {1'b0}}, fft_post_pos};
      wire fft_post_n2 = fft_post_pos_ext[fft_post_n2_bit];
      wire fft_post_n1 = fft_post_pos_ext[fft_post_n1_bit];
      wire [2:0] fft_post_shift = 3'd6 - fft_post_cfg_log2q;

      always @(*) begin
        case ({
          fft_post_n2, fft_post_n1
        })
          2'b00:   fft_post_exp = {ADDR_W{1'b0}};
          2'b01:   fft_post_exp = fft_post_n3;
          2'b10:   fft_post_exp = fft_post_n3 << 1;
          default: fft_post_exp = fft_post_n3 + (fft_post_n3 << 1);
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_post_pos_q <= POS_IDLE;
        end else if (fft_post_pos != POS_IDLE) begin
          fft_post_pos_q <= fft_post_pos + 1'b1;
        end
      end

      always @(posedge clk) begin
        fft_post_addr_s1 <= fft_post_exp << fft_post_shift;
      end

      // Table word {Wi, Wr}, one cycle after the address
      wire [2*TW_W-1:0] fft_post_w_s2;

      bz_xf_twiddle_rom u_rom (
          .clk       (clk),
          .rom_enable(1'b1),
          .rom_addr  (fft_post_addr_s1),
          .rom_data  (fft_post_w_s2)
      );

      reg [2*W-1:0] fft_post_x_s2;

      always @(posedge clk) begin
        fft_post_x_s2 <= fft_post_x_s1;
      end

      // Products rr, ii, ri and ir, ready at s5
      wire signed [W-1:0] fft_post_x_re = fft_post_x_s2[0+:W];
      wire signed [W-1:0] fft_post_x_im = fft_post_x_s2[W+:W];
      wire signed [TW_W-1:0] fft_post_w_re = fft_post_w_s2[0+:TW_W];
      wire signed [TW_W-1:0] fft_post_w_im = fft_post_w_s2[TW_W+:TW_W];
      wire signed [PROD_W-1:0] fft_post_p_rr_s5;
      wire signed [PROD_W-1:0] fft_post_p_ii_s5;
      wire signed [PROD_W-1:0] fft_post_p_ri_s5;
      wire signed [PROD_W-1:0] fft_post_p_ir_s5;

      bz_ce_mul #(
          .A_W(W),
          .B_W(TW_W)
      ) u_mul_rr (
          .clk  (clk),
          .mul_a(fft_post_x_re),
          .mul_b(fft_post_w_re),
          .mul_p(fft_post_p_rr_s5)
      );

      bz_ce_mul #(
          .A_W(W),
          .B_W(TW_W)
      ) u_mul_ii (
          .clk  (clk),
          .mul_a(fft_post_x_im),
          .mul_b(fft_post_w_im),
          .mul_p(fft_post_p_ii_s5)
      );

      bz_ce_mul #(
          .A_W(W),
          .B_W(TW_W)
      ) u_mul_ri (
          .clk  (clk),
          .mul_a(fft_post_x_re),
          .mul_b(fft_post_w_im),
          .mul_p(fft_post_p_ri_s5)
      );

      bz_ce_mul #(
          .A_W(W),
          .B_W(TW_W)
      ) u_mul_ir (
          .clk  (clk),
          .mul_a(fft_post_x_im),
          .mul_b(fft_post_w_re),
          .mul_p(fft_post_p_ir_s5)
      );

      // Exact complex sum with the rounding constant
      wire signed [SUM_W-1:0] fft_post_rr = {fft_post_p_rr_s5[PROD_W-1], fft_post_p_rr_s5};
      wire signed [SUM_W-1:0] fft_post_ii = {fft_post_p_ii_s5[PROD_W-1], fft_post_p_ii_s5};
      wire signed [SUM_W-1:0] fft_post_ri = {fft_post_p_ri_s5[PROD_W-1], fft_post_p_ri_s5};
      wire signed [SUM_W-1:0] fft_post_ir = {fft_post_p_ir_s5[PROD_W-1], fft_post_p_ir_s5};
      wire signed [SUM_W-1:0] fft_post_half = {{(SUM_W - CE_TW_FRAC) {1'b0}}, 1'b1, {(CE_TW_FRAC - 1) {1'b0}}};
      // Bits below the rounding point are dropped
      // verilator lint_off UNUSEDSIGNAL
      wire signed [SUM_W-1:0] fft_post_sum_re;
      wire signed [SUM_W-1:0] fft_post_sum_im;
      // verilator lint_on UNUSEDSIGNAL

      if (INVERSE != 0) begin : g_conj
        assign fft_post_sum_re = fft_post_rr + fft_post_ii + fft_post_half;
        assign fft_post_sum_im = fft_post_ir - fft_post_ri + fft_post_half;
      end else begin : g_plain
        assign fft_post_sum_re = fft_post_rr - fft_post_ii + fft_post_half;
        assign fft_post_sum_im = fft_post_ri + fft_post_ir + fft_post_half;
      end

      reg signed [RND_W-1:0] fft_post_re_s6;
      reg signed [RND_W-1:0] fft_post_im_s6;

      always @(posedge clk) begin
        fft_post_re_s6 <= fft_post_sum_re[SUM_W-1:CE_TW_FRAC];
        fft_post_im_s6 <= fft_post_sum_im[SUM_W-1:CE_TW_FRAC];
      end

      // Saturate
      wire [RND_W-W:0] fft_post_re_top = fft_post_re_s6[RND_W-1:W-1];
      wire [RND_W-W:0] fft_post_im_top = fft_post_im_s6[RND_W-1:W-1];
      wire fft_post_re_fits = (&fft_post_re_top) || !(|fft_post_re_top);
      wire fft_post_im_fits = (&fft_post_im_top) || !(|fft_post_im_top);
      reg [W-1:0] fft_post_re_s7;
      reg [W-1:0] fft_post_im_s7;

      always @(posedge clk) begin
        fft_post_re_s7 <= fft_post_re_fits ? fft_post_re_s6[W-1:0] : {fft_post_re_s6[RND_W-1], {(W - 1) {~fft_post_re_s6[RND_W-1]}}};
        fft_post_im_s7 <= fft_post_im_fits ? fft_post_im_s6[W-1:0] : {fft_post_im_s6[RND_W-1], {(W - 1) {~fft_post_im_s6[RND_W-1]}}};
      end

      // First flag alongside
      reg [5:0] fft_post_first_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_post_first_q <= 6'd0;
        end else begin
          fft_post_first_q <= {fft_post_first_q[4:0], fft_post_first_s1};
        end
      end

      assign fft_post_out_first = fft_post_first_q[5];
      assign fft_post_out_data  = {fft_post_im_s7, fft_post_re_s7};
    end
  endgenerate

endmodule
