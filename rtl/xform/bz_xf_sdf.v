// Elastic single-delay-feedback butterfly stage, two lanes of four channels.
// The delay line is a FIFO: the first half of each block is pushed, the
// second half pops its partner, outputs the sum and pushes the difference,
// and the differences leave as soon as the block is complete, with or
// without new input. Input positions come from a counter driven by valid
// samples, so gaps and frame boundaries need no special handling.
module bz_xf_sdf (
    clk,
    rst_n,
    xf_sdf_enable,
    xf_sdf_cfg_bypass,
    xf_sdf_cfg_log2d,
    xf_sdf_in_valid,
    xf_sdf_in_data,
    xf_sdf_in_pt,
    xf_sdf_in_first,
    xf_sdf_out_valid,
    xf_sdf_out_data,
    xf_sdf_out_pt,
    xf_sdf_out_first,
    xf_sdf_busy
);
  `include "bz_defs.vh"
  `include "bz_xf.vh"
  parameter integer ADDR_W = 9;
  parameter integer ROT = XF_ROT_NONE;

  input wire clk;
  input wire rst_n;
  input wire xf_sdf_enable;
  input wire xf_sdf_cfg_bypass;
  input wire [XF_LOG2D_W-1:0] xf_sdf_cfg_log2d;
  input wire xf_sdf_in_valid;
  input wire [XF_WORD_W-1:0] xf_sdf_in_data;
  input wire [BZ_PT_W-1:0] xf_sdf_in_pt;
  input wire xf_sdf_in_first;
  output wire xf_sdf_out_valid;
  output wire [XF_WORD_W-1:0] xf_sdf_out_data;
  output wire [BZ_PT_W-1:0] xf_sdf_out_pt;
  output wire xf_sdf_out_first;
  output wire xf_sdf_busy;

  localparam integer DEPTH = 1 << ADDR_W;

  reg [XF_POS_W-1:0] xf_sdf_pos_q;
  reg [ADDR_W:0] xf_sdf_pend_q;
  reg [ADDR_W:0] xf_sdf_occ_q;
  reg [ADDR_W-1:0] xf_sdf_wr_ptr_q;
  reg [ADDR_W-1:0] xf_sdf_rd_ptr_q;
  reg [BZ_PT_W-1:0] xf_sdf_diff_pt_q;

  reg xf_sdf_drain_s1;
  reg xf_sdf_bf_s1;
  reg xf_sdf_fill_s1;
  reg xf_sdf_rot_s1;
  reg xf_sdf_first_s1;
  reg [BZ_PT_W-1:0] xf_sdf_pt_s1;
  reg [ADDR_W-1:0] xf_sdf_waddr_s1;
  reg [XF_WORD_W-1:0] xf_sdf_x_s1;

  reg xf_sdf_valid_s2;
  reg xf_sdf_first_s2;
  reg [BZ_PT_W-1:0] xf_sdf_pt_s2;
  reg [XF_WORD_W-1:0] xf_sdf_data_s2;
  reg xf_sdf_wr_en_s2;
  reg [ADDR_W-1:0] xf_sdf_waddr_s2;
  reg [XF_WORD_W-1:0] xf_sdf_wdata_s2;

  wire [XF_WORD_W-1:0] xf_sdf_rd_data;

  // Position and phase of the incoming sample
  wire xf_sdf_in_live = xf_sdf_in_valid && !xf_sdf_cfg_bypass;
  wire [XF_POS_W-1:0] xf_sdf_pos_s0 = xf_sdf_in_first ? {XF_POS_W{1'b0}} : xf_sdf_pos_q;
  wire [15:0] xf_sdf_pos_ext = {{(16 - XF_POS_W) {1'b0}}, xf_sdf_pos_s0};
  wire [15:0] xf_sdf_idle_ext = {{(16 - XF_POS_W) {1'b0}}, xf_sdf_pos_q};
  wire [3:0] xf_sdf_phase_bit = {1'b0, xf_sdf_cfg_log2d} + 4'd2;
  wire [3:0] xf_sdf_parent_bit = {1'b0, xf_sdf_cfg_log2d} + 4'd3;
  wire xf_sdf_phase_s0 = xf_sdf_pos_ext[xf_sdf_phase_bit];
  wire xf_sdf_parent_s0 = xf_sdf_pos_ext[xf_sdf_parent_bit];
  wire xf_sdf_idle_phase = xf_sdf_idle_ext[xf_sdf_phase_bit];
  wire [XF_POS_W-1:0] xf_sdf_half_pos = {{(XF_POS_W - 3) {1'b0}}, 3'd4} << xf_sdf_cfg_log2d;

  // Pops: the partner of a second-half sample, or a pending difference once
  // the block is complete
  wire xf_sdf_pop_partner = xf_sdf_in_live && xf_sdf_phase_s0;
  wire xf_sdf_cur_phase = xf_sdf_in_live ? xf_sdf_phase_s0 : xf_sdf_idle_phase;
  wire xf_sdf_pop_diff = (xf_sdf_pend_q != {(ADDR_W + 1) {1'b0}}) && !xf_sdf_cur_phase && !xf_sdf_cfg_bypass;
  wire xf_sdf_pop = xf_sdf_pop_partner || xf_sdf_pop_diff;
  wire xf_sdf_fill = xf_sdf_in_live && !xf_sdf_phase_s0;

  // Decision stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_sdf_pos_q <= {XF_POS_W{1'b0}};
      xf_sdf_pend_q <= {(ADDR_W + 1) {1'b0}};
      xf_sdf_occ_q <= {(ADDR_W + 1) {1'b0}};
      xf_sdf_wr_ptr_q <= {ADDR_W{1'b0}};
      xf_sdf_rd_ptr_q <= {ADDR_W{1'b0}};
      xf_sdf_diff_pt_q <= {BZ_PT_W{1'b0}};
      xf_sdf_drain_s1 <= 1'b0;
      xf_sdf_bf_s1 <= 1'b0;
      xf_sdf_fill_s1 <= 1'b0;
      xf_sdf_rot_s1 <= 1'b0;
      xf_sdf_first_s1 <= 1'b0;
      xf_sdf_pt_s1 <= {BZ_PT_W{1'b0}};
      xf_sdf_waddr_s1 <= {ADDR_W{1'b0}};
    end else if (xf_sdf_enable) begin
      if (xf_sdf_in_live) begin
        xf_sdf_pos_q <= xf_sdf_pos_s0 + 1'b1;
        xf_sdf_wr_ptr_q <= xf_sdf_wr_ptr_q + 1'b1;
      end
      if (xf_sdf_pop) begin
        xf_sdf_rd_ptr_q <= xf_sdf_rd_ptr_q + 1'b1;
      end
      if (xf_sdf_pop_partner) begin
        xf_sdf_diff_pt_q <= xf_sdf_in_pt;
      end
      xf_sdf_pend_q <= xf_sdf_pend_q + {{ADDR_W{1'b0}}, xf_sdf_pop_partner} - {{ADDR_W{1'b0}}, xf_sdf_pop_diff};
      xf_sdf_occ_q <= xf_sdf_occ_q + {{ADDR_W{1'b0}}, xf_sdf_in_live} - {{ADDR_W{1'b0}}, xf_sdf_pop};
      xf_sdf_drain_s1 <= xf_sdf_pop_diff;
      xf_sdf_bf_s1 <= xf_sdf_pop_partner;
      xf_sdf_fill_s1 <= xf_sdf_fill;
      xf_sdf_rot_s1 <= xf_sdf_parent_s0;
      xf_sdf_first_s1 <= xf_sdf_pop_partner && (xf_sdf_pos_s0 == xf_sdf_half_pos);
      xf_sdf_pt_s1 <= xf_sdf_pop_partner ? xf_sdf_in_pt : xf_sdf_diff_pt_q;
      xf_sdf_waddr_s1 <= xf_sdf_wr_ptr_q;
    end
  end

  always @(posedge clk) begin
    if (xf_sdf_enable && xf_sdf_in_live) begin
      xf_sdf_x_s1 <= xf_sdf_in_data;
    end
  end

  // Delay line
  bz_ram_dp #(
      .WIDTH (XF_WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_delay (
      .clk        (clk),
      .ram_wr_en  (xf_sdf_wr_en_s2 && xf_sdf_enable),
      .ram_wr_addr(xf_sdf_waddr_s2),
      .ram_wr_data(xf_sdf_wdata_s2),
      .ram_rd_en  (xf_sdf_pop && xf_sdf_enable),
      .ram_rd_addr(xf_sdf_rd_ptr_q),
      .ram_rd_data(xf_sdf_rd_data)
  );

  // Butterfly, per lane
  wire [XF_WORD_W-1:0] xf_sdf_sum_s1;
  wire [XF_WORD_W-1:0] xf_sdf_diff_s1;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [XF_W-1:0] a_re = xf_sdf_rd_data[XF_CPLX_W*lane+:XF_W];
      wire [XF_W-1:0] a_im = xf_sdf_rd_data[XF_CPLX_W*lane+XF_W+:XF_W];
      wire [XF_W-1:0] x_re = xf_sdf_x_s1[XF_CPLX_W*lane+:XF_W];
      wire [XF_W-1:0] x_im = xf_sdf_x_s1[XF_CPLX_W*lane+XF_W+:XF_W];
      wire rot_in = (ROT == XF_ROT_IN_MJ) && xf_sdf_rot_s1;
      wire rot_diff = (ROT == XF_ROT_DIFF_PJ) && xf_sdf_rot_s1;

      // -j on the second input, (re, im) -> (im, -re), and +j on the
      // difference, (re, im) -> (-im, re). Each signed part gets its own adder
      // rather than a negation behind the butterfly, which would not fit.
      wire [XF_W-1:0] b_re = rot_in ? x_im : x_re;
      wire [XF_W-1:0] sum_re;
      wire [XF_W-1:0] diff_re;
      wire [XF_W-1:0] sum_im;
      wire [XF_W-1:0] diff_im;
      wire [XF_W-1:0] diff_im_neg;

      bz_xf_csadd u_sum_re (
          .xf_cs_a    (a_re),
          .xf_cs_b    (b_re),
          .xf_cs_carry(1'b0),
          .xf_cs_sum  (sum_re)
      );

      bz_xf_csadd u_diff_re (
          .xf_cs_a    (a_re),
          .xf_cs_b    (~b_re),
          .xf_cs_carry(1'b1),
          .xf_cs_sum  (diff_re)
      );

      bz_xf_csadd u_sum_im (
          .xf_cs_a    (a_im),
          .xf_cs_b    (rot_in ? ~x_re : x_im),
          .xf_cs_carry(rot_in),
          .xf_cs_sum  (sum_im)
      );

      bz_xf_csadd u_diff_im (
          .xf_cs_a    (a_im),
          .xf_cs_b    (rot_in ? x_re : ~x_im),
          .xf_cs_carry(!rot_in),
          .xf_cs_sum  (diff_im)
      );

      bz_xf_csadd u_diff_im_neg (
          .xf_cs_a    (x_im),
          .xf_cs_b    (~a_im),
          .xf_cs_carry(1'b1),
          .xf_cs_sum  (diff_im_neg)
      );

      assign xf_sdf_sum_s1[XF_CPLX_W*lane+:XF_CPLX_W] = {sum_im, sum_re};
      assign xf_sdf_diff_s1[XF_CPLX_W*lane+:XF_CPLX_W] = rot_diff ? {diff_re, diff_im_neg} : {diff_im, diff_re};
    end
  endgenerate

  // Output and write-back stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_sdf_valid_s2 <= 1'b0;
      xf_sdf_first_s2 <= 1'b0;
      xf_sdf_pt_s2 <= {BZ_PT_W{1'b0}};
      xf_sdf_wr_en_s2 <= 1'b0;
      xf_sdf_waddr_s2 <= {ADDR_W{1'b0}};
    end else if (xf_sdf_enable) begin
      xf_sdf_valid_s2 <= xf_sdf_bf_s1 || xf_sdf_drain_s1;
      xf_sdf_first_s2 <= xf_sdf_first_s1;
      xf_sdf_pt_s2 <= xf_sdf_pt_s1;
      xf_sdf_wr_en_s2 <= xf_sdf_bf_s1 || xf_sdf_fill_s1;
      xf_sdf_waddr_s2 <= xf_sdf_waddr_s1;
    end
  end

  always @(posedge clk) begin
    if (xf_sdf_enable) begin
      xf_sdf_data_s2  <= xf_sdf_bf_s1 ? xf_sdf_sum_s1 : xf_sdf_rd_data;
      xf_sdf_wdata_s2 <= xf_sdf_bf_s1 ? xf_sdf_diff_s1 : xf_sdf_x_s1;
    end
  end

  assign xf_sdf_out_valid = xf_sdf_cfg_bypass ? xf_sdf_in_valid : xf_sdf_valid_s2;
  assign xf_sdf_out_data = xf_sdf_cfg_bypass ? xf_sdf_in_data : xf_sdf_data_s2;
  assign xf_sdf_out_pt = xf_sdf_cfg_bypass ? xf_sdf_in_pt : xf_sdf_pt_s2;
  assign xf_sdf_out_first = xf_sdf_cfg_bypass ? xf_sdf_in_first : xf_sdf_first_s2;
  assign xf_sdf_busy = (xf_sdf_occ_q != {(ADDR_W + 1) {1'b0}}) || xf_sdf_drain_s1 || xf_sdf_bf_s1 || xf_sdf_fill_s1 ||
      xf_sdf_valid_s2 || xf_sdf_wr_en_s2;

endmodule
