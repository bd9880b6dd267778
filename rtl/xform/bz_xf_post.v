// Scale and twiddle after a butterfly pair, two lanes.
// Every active post stage halves with rounding. A twiddle stage then looks up
// W_L^(n3 (n1 + 2 n2)) from the sample position in a 256-point table and
// multiplies, conjugated for the inverse transform. Each product is formed as
// four partial products of 9-bit halves, and the sums of a lane's products are
// taken in a low part and a high part first and joined in the last stage.
module bz_xf_post (
    clk,
    rst_n,
    xf_post_enable,
    xf_post_cfg_mode,
    xf_post_cfg_log2d,
    xf_post_in_valid,
    xf_post_in_data,
    xf_post_in_pt,
    xf_post_in_first,
    xf_post_out_valid,
    xf_post_out_data,
    xf_post_out_pt,
    xf_post_out_first,
    xf_post_busy
);
  `include "bz_defs.vh"
  `include "bz_xf.vh"
  parameter integer CONJ = 0;
  parameter integer HAS_TW = 1;

  input wire clk;
  input wire rst_n;
  input wire xf_post_enable;
  input wire [1:0] xf_post_cfg_mode;
  input wire [XF_LOG2D_W-1:0] xf_post_cfg_log2d;
  input wire xf_post_in_valid;
  input wire [XF_WORD_W-1:0] xf_post_in_data;
  input wire [BZ_PT_W-1:0] xf_post_in_pt;
  input wire xf_post_in_first;
  output wire xf_post_out_valid;
  output wire [XF_WORD_W-1:0] xf_post_out_data;
  output wire [BZ_PT_W-1:0] xf_post_out_pt;
  output wire xf_post_out_first;
  output wire xf_post_busy;

  localparam integer MW = BZ_MANT_W;
  localparam integer SUM_W = XF_PROD_W + 2;
  localparam integer HW = MW / 2;
  localparam integer LOW_W = 21;
  localparam integer HIGH_W = 20;

  wire xf_post_bypass = (xf_post_cfg_mode == XF_POST_BYPASS);
  wire xf_post_tw = (xf_post_cfg_mode == XF_POST_SCALE_TW) && (HAS_TW != 0);
  wire xf_post_in_live = xf_post_in_valid && !xf_post_bypass;

  reg [XF_POS_W-1:0] xf_post_pos_q;
  reg xf_post_valid_t1;
  reg xf_post_first_t1;
  reg [BZ_PT_W-1:0] xf_post_pt_t1;
  reg [4*MW-1:0] xf_post_x_t1;
  reg xf_post_valid_t2;
  reg xf_post_first_t2;
  reg [BZ_PT_W-1:0] xf_post_pt_t2;
  reg xf_post_valid_t3;
  reg xf_post_first_t3;
  reg [BZ_PT_W-1:0] xf_post_pt_t3;
  reg xf_post_valid_t4;
  reg xf_post_first_t4;
  reg [BZ_PT_W-1:0] xf_post_pt_t4;
  reg xf_post_valid_t5;
  reg xf_post_first_t5;
  reg [BZ_PT_W-1:0] xf_post_pt_t5;
  wire [4*MW-1:0] xf_post_y_t5;

  // Twiddle exponent from the per-channel position m = pos / 4. We form the
  // table address of the next expected position a cycle ahead, because the
  // exponent, shift and table decode do not fit one cycle together.
  wire [XF_POS_W-1:0] xf_post_pos_t0 = xf_post_in_first ? {XF_POS_W{1'b0}} : xf_post_pos_q;
  wire [XF_POS_W-1:0] xf_post_pos_next = xf_post_pos_t0 + 1'b1;
  wire [XF_POS_W-3:0] xf_post_m_next = xf_post_pos_next[XF_POS_W-1:2];
  wire [15:0] xf_post_m_ext = {{(18 - XF_POS_W) {1'b0}}, xf_post_m_next};
  wire [XF_POS_W-3:0] xf_post_n3_mask = ~({(XF_POS_W - 2) {1'b1}} << xf_post_cfg_log2d);
  wire [XF_TW_ADDR_W-1:0] xf_post_n3 = xf_post_m_next & xf_post_n3_mask;
  wire xf_post_n2 = xf_post_m_ext[{1'b0, xf_post_cfg_log2d}];
  wire xf_post_n1 = xf_post_m_ext[{1'b0, xf_post_cfg_log2d}+4'd1];
  reg [XF_TW_ADDR_W-1:0] xf_post_q_next;
  always @(*) begin
    case ({
      xf_post_n2, xf_post_n1
    })
      2'b00:   xf_post_q_next = {XF_TW_ADDR_W{1'b0}};
      2'b01:   xf_post_q_next = xf_post_n3;
      2'b10:   xf_post_q_next = xf_post_n3 << 1;
      default: xf_post_q_next = xf_post_n3 + (xf_post_n3 << 1);
    endcase
  end
  wire [2:0] xf_post_tw_shift = 3'd6 - xf_post_cfg_log2d;
  reg [XF_TW_ADDR_W-1:0] xf_post_tw_addr_q;

  // Position 0 has address 0. The address formed after the last sample of a
  // whole frame is 0 as well, so a first sample needs no case of its own on
  // the table's path. Unread in the last post stage.
  // verilator lint_off UNUSEDSIGNAL
  wire [XF_TW_ADDR_W-1:0] xf_post_tw_addr = xf_post_tw_addr_q;
  // verilator lint_on UNUSEDSIGNAL

  // Unread in the last post stage, which has no table
  // verilator lint_off UNUSEDSIGNAL
  wire [2*MW-1:0] xf_post_w_t1;
  // verilator lint_on UNUSEDSIGNAL

  generate
    if (HAS_TW != 0) begin : g_rom
      bz_xf_twiddle_rom u_rom (
          .clk       (clk),
          .rom_enable(xf_post_enable && xf_post_in_live && xf_post_tw),
          .rom_addr  (xf_post_tw_addr),
          .rom_data  (xf_post_w_t1)
      );
    end else begin : g_no_rom
      assign xf_post_w_t1 = {2 * MW{1'b0}};
    end
  endgenerate

  // Scale: sat(rnd(x, 1), 18)
  wire [4*MW-1:0] xf_post_scaled_t0;
  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_scale
      wire signed [XF_W:0] x = {
        xf_post_in_data[XF_W*part+XF_W-1], xf_post_in_data[XF_W*part+:XF_W]
      };
      // The rounded-away bit
      // verilator lint_off UNUSEDSIGNAL
      wire signed [XF_W:0] sum = x + {{XF_W{1'b0}}, 1'b1};
      // verilator lint_on UNUSEDSIGNAL
      wire [XF_W-1:0] half = sum[XF_W:1];
      wire [XF_W-MW:0] top = half[XF_W-1:MW-1];
      wire fits = (&top) || !(|top);
      assign xf_post_scaled_t0[MW*part+:MW] = fits ? half[MW-1:0] : {half[XF_W-1], {(MW - 1) {~half[XF_W-1]}}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_post_pos_q <= {XF_POS_W{1'b0}};
      xf_post_tw_addr_q <= {XF_TW_ADDR_W{1'b0}};
      xf_post_valid_t1 <= 1'b0;
      xf_post_first_t1 <= 1'b0;
      xf_post_pt_t1 <= {BZ_PT_W{1'b0}};
      xf_post_valid_t2 <= 1'b0;
      xf_post_first_t2 <= 1'b0;
      xf_post_pt_t2 <= {BZ_PT_W{1'b0}};
      xf_post_valid_t3 <= 1'b0;
      xf_post_first_t3 <= 1'b0;
      xf_post_pt_t3 <= {BZ_PT_W{1'b0}};
      xf_post_valid_t4 <= 1'b0;
      xf_post_first_t4 <= 1'b0;
      xf_post_pt_t4 <= {BZ_PT_W{1'b0}};
      xf_post_valid_t5 <= 1'b0;
      xf_post_first_t5 <= 1'b0;
      xf_post_pt_t5 <= {BZ_PT_W{1'b0}};
    end else if (xf_post_enable) begin
      if (xf_post_in_live) begin
        xf_post_pos_q <= xf_post_pos_next;
        xf_post_tw_addr_q <= xf_post_q_next << xf_post_tw_shift;
      end
      xf_post_valid_t1 <= xf_post_in_live;
      xf_post_first_t1 <= xf_post_in_first;
      xf_post_pt_t1 <= xf_post_in_pt;
      xf_post_valid_t2 <= xf_post_valid_t1 && xf_post_tw;
      xf_post_first_t2 <= xf_post_first_t1;
      xf_post_pt_t2 <= xf_post_pt_t1;
      xf_post_valid_t3 <= xf_post_valid_t2;
      xf_post_first_t3 <= xf_post_first_t2;
      xf_post_pt_t3 <= xf_post_pt_t2;
      xf_post_valid_t4 <= xf_post_valid_t3;
      xf_post_first_t4 <= xf_post_first_t3;
      xf_post_pt_t4 <= xf_post_pt_t3;
      xf_post_valid_t5 <= xf_post_valid_t4;
      xf_post_first_t5 <= xf_post_first_t4;
      xf_post_pt_t5 <= xf_post_pt_t4;
    end
  end

  always @(posedge clk) begin
    if (xf_post_enable && xf_post_in_live) begin
      xf_post_x_t1 <= xf_post_scaled_t0;
    end
  end

  // Operand copies, partial products, part sums, then the joined sum
  genvar lane;
  generate
    if (HAS_TW != 0) begin : g_mul
      for (lane = 0; lane < 2; lane = lane + 1) begin : g_tw
        wire signed [MW-1:0] x_re = xf_post_x_t1[2*MW*lane+:MW];
        wire signed [MW-1:0] x_im = xf_post_x_t1[2*MW*lane+MW+:MW];
        wire signed [MW-1:0] w_re = xf_post_w_t1[0+:MW];
        wire signed [MW-1:0] w_im = xf_post_w_t1[MW+:MW];

        wire load = xf_post_enable && xf_post_valid_t1 && xf_post_tw;
        wire mul = xf_post_enable && xf_post_valid_t2;
        wire signed [MW-1:0] p_hh_t3[0:3];
        wire signed [MW-1:0] p_hl_t3[0:3];
        wire signed [MW-1:0] p_lh_t3[0:3];
        wire [MW-1:0] p_ll_t3[0:3];
        wire [LOW_W-1:0] low[0:3];
        wire signed [HIGH_W-1:0] high[0:3];
        reg [LOW_W-BZ_TW_FRAC-1:0] low_re_t4;
        reg [LOW_W-BZ_TW_FRAC-1:0] low_im_t4;
        reg signed [HIGH_W-1:0] high_re_t4;
        reg signed [HIGH_W-1:0] high_im_t4;
        reg [MW-1:0] y_re_t5;
        reg [MW-1:0] y_im_t5;

        // Products rr, ii, ri and ir
        genvar prod;
        for (prod = 0; prod < 4; prod = prod + 1) begin : g_prod
          wire [MW-1:0] x = (prod == 0 || prod == 2) ? x_re : x_im;
          wire [MW-1:0] w = (prod == 0 || prod == 3) ? w_re : w_im;

          bz_xf_pprod u_pprod (
              .clk       (clk),
              .xf_pp_load(load),
              .xf_pp_mul (mul),
              .xf_pp_x   (x),
              .xf_pp_w   (w),
              .xf_pp_hh  (p_hh_t3[prod]),
              .xf_pp_hl  (p_hl_t3[prod]),
              .xf_pp_lh  (p_lh_t3[prod]),
              .xf_pp_ll  (p_ll_t3[prod])
          );

          // The product is high * 2^18 + low, low unsigned
          wire [HW:0] mid = {1'b0, p_hl_t3[prod][HW-1:0]} + {1'b0, p_lh_t3[prod][HW-1:0]};
          assign low[prod] = {{(LOW_W - MW) {1'b0}}, p_ll_t3[prod]} + {{(LOW_W - 2 * HW - 1) {1'b0}}, mid, {HW{1'b0}}};
          assign high[prod] = {{(HIGH_W - MW) {p_hh_t3[prod][MW-1]}}, p_hh_t3[prod]} +
              {{(HIGH_W - HW) {p_hl_t3[prod][MW-1]}}, p_hl_t3[prod][MW-1:HW]} +
              {{(HIGH_W - HW) {p_lh_t3[prod][MW-1]}}, p_lh_t3[prod][MW-1:HW]};
        end

        // Exact sums with the rounding constant, in two parts. A difference
        // moves 3 * 2^18 from the high part to the low part, so that the low
        // part is never negative and joins without a sign extension.
        wire [LOW_W-1:0] rnd_half = {{(LOW_W - BZ_TW_FRAC) {1'b0}}, 1'b1, {(BZ_TW_FRAC - 1) {1'b0}}};
        wire [LOW_W-1:0] low_bias = {{(LOW_W - 2 * HW - 2) {1'b0}}, 2'd3, {(2 * HW) {1'b0}}};
        wire signed [HIGH_W-1:0] high_bias = 3;
        // Low bits are rounded away
        // verilator lint_off UNUSEDSIGNAL
        wire [LOW_W-1:0] low_re;
        wire [LOW_W-1:0] low_im;
        // verilator lint_on UNUSEDSIGNAL
        wire signed [HIGH_W-1:0] high_re;
        wire signed [HIGH_W-1:0] high_im;
        if (CONJ != 0) begin : g_conj
          assign low_re  = low[0] + low[1] + rnd_half;
          assign high_re = high[0] + high[1];
          assign low_im  = low[3] - low[2] + rnd_half + low_bias;
          assign high_im = high[3] - high[2] - high_bias;
        end else begin : g_plain
          assign low_re  = low[0] - low[1] + rnd_half + low_bias;
          assign high_re = high[0] - high[1] - high_bias;
          assign low_im  = low[2] + low[3] + rnd_half;
          assign high_im = high[2] + high[3];
        end

        always @(posedge clk) begin
          if (xf_post_enable && xf_post_valid_t3) begin
            low_re_t4  <= low_re[LOW_W-1:BZ_TW_FRAC];
            high_re_t4 <= high_re;
            low_im_t4  <= low_im[LOW_W-1:BZ_TW_FRAC];
            high_im_t4 <= high_im;
          end
        end

        // Join the parts and saturate
        wire signed [SUM_W-BZ_TW_FRAC-1:0] y_re_sh = {high_re_t4, {(2 * HW - BZ_TW_FRAC) {1'b0}}} +
            {{(SUM_W - LOW_W) {1'b0}}, low_re_t4};
        wire signed [SUM_W-BZ_TW_FRAC-1:0] y_im_sh = {high_im_t4, {(2 * HW - BZ_TW_FRAC) {1'b0}}} +
            {{(SUM_W - LOW_W) {1'b0}}, low_im_t4};
        wire [SUM_W-BZ_TW_FRAC-MW:0] re_top = y_re_sh[SUM_W-BZ_TW_FRAC-1:MW-1];
        wire [SUM_W-BZ_TW_FRAC-MW:0] im_top = y_im_sh[SUM_W-BZ_TW_FRAC-1:MW-1];
        wire re_fits = (&re_top) || !(|re_top);
        wire im_fits = (&im_top) || !(|im_top);

        always @(posedge clk) begin
          if (xf_post_enable && xf_post_valid_t4) begin
            y_re_t5 <= re_fits ? y_re_sh[MW-1:0] : {y_re_sh[SUM_W-BZ_TW_FRAC-1], {(MW - 1) {~y_re_sh[SUM_W-BZ_TW_FRAC-1]}}};
            y_im_t5 <= im_fits ? y_im_sh[MW-1:0] : {y_im_sh[SUM_W-BZ_TW_FRAC-1], {(MW - 1) {~y_im_sh[SUM_W-BZ_TW_FRAC-1]}}};
          end
        end

        assign xf_post_y_t5[2*MW*lane+:2*MW] = {y_im_t5, y_re_t5};
      end
    end else begin : g_no_mul
      assign xf_post_y_t5 = {4 * MW{1'b0}};
    end
  endgenerate

  // Sign-extend the 18-bit result back onto the butterfly width
  wire [4*MW-1:0] xf_post_result = xf_post_tw ? xf_post_y_t5 : xf_post_x_t1;
  wire [XF_WORD_W-1:0] xf_post_result_ext;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_ext
      assign xf_post_result_ext[XF_W*part+:XF_W] = {
        {(XF_W - MW) {xf_post_result[MW*part+MW-1]}}, xf_post_result[MW*part+:MW]
      };
    end
  endgenerate

  assign xf_post_out_valid = xf_post_bypass ? xf_post_in_valid : (xf_post_tw ? xf_post_valid_t5 : xf_post_valid_t1);
  assign xf_post_out_data = xf_post_bypass ? xf_post_in_data : xf_post_result_ext;
  assign xf_post_out_pt = xf_post_bypass ? xf_post_in_pt : (xf_post_tw ? xf_post_pt_t5 : xf_post_pt_t1);
  assign xf_post_out_first = xf_post_bypass ? xf_post_in_first : (xf_post_tw ? xf_post_first_t5 : xf_post_first_t1);
  assign xf_post_busy = xf_post_valid_t1 || xf_post_valid_t2 || xf_post_valid_t3 || xf_post_valid_t4 ||
      xf_post_valid_t5;

endmodule
