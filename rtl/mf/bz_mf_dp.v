// Matched-filter datapath computing z = H^H y per subcarrier, scaled by 2^-(s+1).
// Each beat reads the eight H^H bank words of its antenna group and adds its
// 64 conjugate products into the per-user sums. The eighth beat of a
// subcarrier completes z, which is rounded by s + 1 and written to the z buffer.
// Block-end markers ride the same pipeline so that handovers stay in order.
module bz_mf_dp (
    clk,
    rst_n,
    dp_in_valid,
    dp_in_end,
    dp_in_y,
    dp_in_k,
    dp_in_group,
    dp_in_plane,
    dp_in_gbuf,
    dp_in_zbuf,
    dp_out_end,
    mf_h_rd_en,
    mf_h_rd_plane,
    mf_h_rd_addr,
    chan_h_rd_data,
    mf_gexp_rd_en,
    mf_gexp_rd_buf,
    mf_gexp_rd_addr,
    chan_gexp_rd_data,
    mf_z_wr_en,
    mf_z_wr_buf,
    mf_z_wr_addr,
    mf_z_wr_data
);

  `include "bz_defs.vh"
  `include "bz_mf.vh"

  input wire clk;
  input wire rst_n;
  input wire dp_in_valid;
  input wire dp_in_end;
  input wire [BZ_AXIS_W-1:0] dp_in_y;
  input wire [MF_K_W-1:0] dp_in_k;
  input wire [2:0] dp_in_group;
  input wire dp_in_plane;
  input wire [MF_GBUF_W-1:0] dp_in_gbuf;
  input wire [MF_ZBUF_W-1:0] dp_in_zbuf;
  output wire dp_out_end;
  output wire mf_h_rd_en;
  output wire mf_h_rd_plane;
  output wire [BZ_H_ADDR_W-1:0] mf_h_rd_addr;
  input wire [BZ_NUSR*BZ_H_WORD_W-1:0] chan_h_rd_data;
  output wire mf_gexp_rd_en;
  output wire [MF_GBUF_W-1:0] mf_gexp_rd_buf;
  output wire [MF_K_W-1:0] mf_gexp_rd_addr;
  input wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;
  output reg mf_z_wr_en;
  output reg [MF_ZBUF_W-1:0] mf_z_wr_buf;
  output reg [MF_K_W-1:0] mf_z_wr_addr;
  output reg [BZ_Z_W-1:0] mf_z_wr_data;

  localparam [2:0] LAST_GROUP = 3'd7;
  localparam integer NSTAGE = 9;

  // Halve the incremented value and saturate to the mantissa width
  function [BZ_MANT_W-1:0] dp_sat;
    input [MF_SH_W-1:0] value;
    reg over;
    reg under;
    begin
      under = value[MF_SH_W-1] && !(&value[MF_SH_W-2:BZ_MANT_W]);
      over  = !value[MF_SH_W-1] && (|value[MF_SH_W-2:BZ_MANT_W]);
      if (over) begin
        dp_sat = {1'b0, {(BZ_MANT_W - 1) {1'b1}}};
      end else if (under) begin
        dp_sat = {1'b1, {(BZ_MANT_W - 1) {1'b0}}};
      end else begin
        dp_sat = value[BZ_MANT_W:1];
      end
    end
  endfunction

  function signed [MF_SUM_W-1:0] dp_sext;
    input [MF_PART_W-1:0] value;
    begin
      dp_sext = {{(MF_SUM_W - MF_PART_W) {value[MF_PART_W-1]}}, value};
    end
  endfunction

  genvar gu;
  genvar ga;

  // H^H read of this beat
  assign mf_h_rd_en = dp_in_valid;
  assign mf_h_rd_plane = dp_in_plane;
  assign mf_h_rd_addr = {dp_in_k, dp_in_group};

  // Beat waiting for its H^H words
  // The channel unit registers the H^H read at both ends of its port, so the
  // words come three cycles after the read. The beat waits two cycles here
  // and then meets them in stage 2 as before.
  reg dp_valid_w1;
  reg dp_valid_w2;
  reg dp_end_w1;
  reg dp_end_w2;
  reg [BZ_AXIS_W-1:0] dp_y_w1;
  reg [BZ_AXIS_W-1:0] dp_y_w2;
  reg [MF_K_W-1:0] dp_k_w1;
  reg [MF_K_W-1:0] dp_k_w2;
  reg [2:0] dp_group_w1;
  reg [2:0] dp_group_w2;
  reg [MF_GBUF_W-1:0] dp_gbuf_w1;
  reg [MF_GBUF_W-1:0] dp_gbuf_w2;
  reg [MF_ZBUF_W-1:0] dp_zbuf_w1;
  reg [MF_ZBUF_W-1:0] dp_zbuf_w2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_w1 <= 1'b0;
      dp_valid_w2 <= 1'b0;
      dp_end_w1   <= 1'b0;
      dp_end_w2   <= 1'b0;
      dp_k_w1 <= {MF_K_W{1'b0}};
      dp_k_w2 <= {MF_K_W{1'b0}};
      dp_group_w1 <= 3'd0;
      dp_group_w2 <= 3'd0;
      dp_gbuf_w1 <= {MF_GBUF_W{1'b0}};
      dp_gbuf_w2 <= {MF_GBUF_W{1'b0}};
      dp_zbuf_w1 <= {MF_ZBUF_W{1'b0}};
      dp_zbuf_w2 <= {MF_ZBUF_W{1'b0}};
    end else begin
      dp_valid_w1 <= dp_in_valid;
      dp_valid_w2 <= dp_valid_w1;
      dp_end_w1   <= dp_in_end;
      dp_end_w2   <= dp_end_w1;
      if (dp_in_valid) begin
        dp_k_w1 <= dp_in_k;
        dp_group_w1 <= dp_in_group;
        dp_gbuf_w1 <= dp_in_gbuf;
        dp_zbuf_w1 <= dp_in_zbuf;
      end
      if (dp_valid_w1) begin
        dp_k_w2 <= dp_k_w1;
        dp_group_w2 <= dp_group_w1;
        dp_gbuf_w2 <= dp_gbuf_w1;
        dp_zbuf_w2 <= dp_zbuf_w1;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_in_valid) begin
      dp_y_w1 <= dp_in_y;
    end
    if (dp_valid_w1) begin
      dp_y_w2 <= dp_y_w1;
    end
  end

  // Exponent read on the first group
  assign mf_gexp_rd_en   = dp_valid_w2 && (dp_group_w2 == 3'd0);
  assign mf_gexp_rd_buf  = dp_gbuf_w2;
  assign mf_gexp_rd_addr = dp_k_w2;

  // Control pipeline, indexed by stage
  reg [NSTAGE-1:2] dp_valid_q;
  reg [NSTAGE:2] dp_end_q;
  reg [MF_K_W-1:0] dp_k_q[2:NSTAGE-1];
  reg [2:0] dp_group_q[2:NSTAGE-2];
  reg [MF_ZBUF_W-1:0] dp_zbuf_q[2:NSTAGE-1];
  reg [BZ_GEXP_W-1:0] dp_exp_q[3:NSTAGE-2];
  reg [BZ_GEXP_W-1:0] dp_exp_hold_q;
  integer st;

  // Only the last group's beat goes on past the accumulator
  wire dp_sub_done_s7 = dp_valid_q[7] && (dp_group_q[7] == LAST_GROUP);
  wire [BZ_GEXP_W-1:0] dp_exp_s2 = (dp_group_q[2] == 3'd0) ? chan_gexp_rd_data : dp_exp_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_q <= {(NSTAGE - 2) {1'b0}};
      dp_end_q   <= {(NSTAGE - 1) {1'b0}};
      for (st = 2; st <= NSTAGE - 1; st = st + 1) begin
        dp_k_q[st] <= {MF_K_W{1'b0}};
        dp_zbuf_q[st] <= {MF_ZBUF_W{1'b0}};
      end
      for (st = 2; st <= NSTAGE - 2; st = st + 1) begin
        dp_group_q[st] <= 3'd0;
      end
    end else begin
      dp_valid_q <= {dp_sub_done_s7, dp_valid_q[6:2], dp_valid_w2};
      dp_end_q   <= {dp_end_q[NSTAGE-1:2], dp_end_w2};
      if (dp_valid_w2) begin
        dp_k_q[2] <= dp_k_w2;
        dp_group_q[2] <= dp_group_w2;
        dp_zbuf_q[2] <= dp_zbuf_w2;
      end
      for (st = 3; st <= NSTAGE - 1; st = st + 1) begin
        if (dp_valid_q[st-1]) begin
          dp_k_q[st] <= dp_k_q[st-1];
          dp_zbuf_q[st] <= dp_zbuf_q[st-1];
        end
      end
      for (st = 3; st <= NSTAGE - 2; st = st + 1) begin
        if (dp_valid_q[st-1]) begin
          dp_group_q[st] <= dp_group_q[st-1];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dp_valid_q[2]) begin
      dp_exp_q[3] <= dp_exp_s2;
      if (dp_group_q[2] == 3'd0) begin
        dp_exp_hold_q <= chan_gexp_rd_data;
      end
    end
    for (st = 4; st <= NSTAGE - 2; st = st + 1) begin
      if (dp_valid_q[st-1]) begin
        dp_exp_q[st] <= dp_exp_q[st-1];
      end
    end
  end

  assign dp_out_end = dp_end_q[NSTAGE];

  // Antenna samples
  reg [BZ_AXIS_W-1:0] dp_y_s2;
  reg [BZ_AXIS_W-1:0] dp_y_s3;

  always @(posedge clk) begin
    if (dp_valid_w2) begin
      dp_y_s2 <= dp_y_w2;
    end
    if (dp_valid_q[2]) begin
      dp_y_s3 <= dp_y_s2;
    end
  end

  // Per user conj(h) y products, sums of four and of sixteen, the accumulator,
  // then z rounded by s + 1 in two stages
  generate
    for (gu = 0; gu < BZ_NUSR; gu = gu + 1) begin : g_user
      wire [4*BZ_NGRP*MF_PART_W-1:0] prod_s4;
      reg signed [MF_PART_W-1:0] part_re_s5[0:3];
      reg signed [MF_PART_W-1:0] part_im_s5[0:3];
      reg signed [MF_SUM_W-1:0] sum_re_s6;
      reg signed [MF_SUM_W-1:0] sum_im_s6;
      (* keep *) reg first_s6;
      reg signed [BZ_ZACC_W-1:0] acc_re_s7;
      reg signed [BZ_ZACC_W-1:0] acc_im_s7;
      wire signed [BZ_ZACC_W-1:0] sum_re_ext = {
        {(BZ_ZACC_W - MF_SUM_W) {sum_re_s6[MF_SUM_W-1]}}, sum_re_s6
      };
      wire signed [BZ_ZACC_W-1:0] sum_im_ext = {
        {(BZ_ZACC_W - MF_SUM_W) {sum_im_s6[MF_SUM_W-1]}}, sum_im_s6
      };
      reg signed [MF_SH_W-1:0] half_re_s8;
      reg signed [MF_SH_W-1:0] half_im_s8;
      wire [MF_SH_W-1:0] inc_re_s8 = half_re_s8 + {{(MF_SH_W - 1) {1'b0}}, 1'b1};
      wire [MF_SH_W-1:0] inc_im_s8 = half_im_s8 + {{(MF_SH_W - 1) {1'b0}}, 1'b1};
      integer pi;

      for (ga = 0; ga < BZ_NGRP; ga = ga + 1) begin : g_ant
        wire signed [BZ_CHN_W-1:0] h_re = chan_h_rd_data[gu*BZ_H_WORD_W+ga*2*BZ_CHN_W+:BZ_CHN_W];
        wire signed [ BZ_CHN_W-1:0] h_im = chan_h_rd_data[gu*BZ_H_WORD_W+ga*2*BZ_CHN_W+BZ_CHN_W+:BZ_CHN_W];
        wire signed [BZ_ANT_W-1:0] y_re = dp_y_s3[ga*BZ_LANE_W+:BZ_ANT_W];
        wire signed [BZ_ANT_W-1:0] y_im = dp_y_s3[ga*BZ_LANE_W+BZ_ANT_W+:BZ_ANT_W];
        // The H^H read register is held once per product, and the keep stops
        // synthesis from merging the copies back into one wide fan-out.
        (* keep *) reg signed [BZ_CHN_W-1:0] h_rr_s3;
        (* keep *) reg signed [BZ_CHN_W-1:0] h_ri_s3;
        (* keep *) reg signed [BZ_CHN_W-1:0] h_ii_s3;
        (* keep *) reg signed [BZ_CHN_W-1:0] h_ir_s3;
        reg signed [MF_PROD_W-1:0] rr_s4;
        reg signed [MF_PROD_W-1:0] ii_s4;
        reg signed [MF_PROD_W-1:0] ri_s4;
        reg signed [MF_PROD_W-1:0] ir_s4;

        always @(posedge clk) begin
          if (dp_valid_q[2]) begin
            h_rr_s3 <= h_re;
            h_ri_s3 <= h_re;
            h_ii_s3 <= h_im;
            h_ir_s3 <= h_im;
          end
          if (dp_valid_q[3]) begin
            rr_s4 <= h_rr_s3 * y_re;
            ii_s4 <= h_ii_s3 * y_im;
            ri_s4 <= h_ri_s3 * y_im;
            ir_s4 <= h_ir_s3 * y_re;
          end
        end

        assign prod_s4[(4*ga+0)*MF_PART_W+:MF_PART_W] = {{2{rr_s4[MF_PROD_W-1]}}, rr_s4};
        assign prod_s4[(4*ga+1)*MF_PART_W+:MF_PART_W] = {{2{ii_s4[MF_PROD_W-1]}}, ii_s4};
        assign prod_s4[(4*ga+2)*MF_PART_W+:MF_PART_W] = {{2{ri_s4[MF_PROD_W-1]}}, ri_s4};
        assign prod_s4[(4*ga+3)*MF_PART_W+:MF_PART_W] = {{2{ir_s4[MF_PROD_W-1]}}, ir_s4};
      end

      // Re is h_re y_re + h_im y_im and Im is h_re y_im - h_im y_re, two antennas a part
      always @(posedge clk) begin
        if (dp_valid_q[4]) begin
          for (pi = 0; pi < 4; pi = pi + 1) begin
            part_re_s5[pi] <= $signed(
                prod_s4[(8*pi+0)*MF_PART_W+:MF_PART_W]
            ) + $signed(
                prod_s4[(8*pi+1)*MF_PART_W+:MF_PART_W]
            ) + $signed(
                prod_s4[(8*pi+4)*MF_PART_W+:MF_PART_W]
            ) + $signed(
                prod_s4[(8*pi+5)*MF_PART_W+:MF_PART_W]
            );
            part_im_s5[pi] <= $signed(
                prod_s4[(8*pi+2)*MF_PART_W+:MF_PART_W]
            ) - $signed(
                prod_s4[(8*pi+3)*MF_PART_W+:MF_PART_W]
            ) + $signed(
                prod_s4[(8*pi+6)*MF_PART_W+:MF_PART_W]
            ) - $signed(
                prod_s4[(8*pi+7)*MF_PART_W+:MF_PART_W]
            );
          end
        end
        if (dp_valid_q[5]) begin
          sum_re_s6 <= dp_sext(
              part_re_s5[0]
          ) + dp_sext(
              part_re_s5[1]
          ) + dp_sext(
              part_re_s5[2]
          ) + dp_sext(
              part_re_s5[3]
          );
          sum_im_s6 <= dp_sext(
              part_im_s5[0]
          ) + dp_sext(
              part_im_s5[1]
          ) + dp_sext(
              part_im_s5[2]
          ) + dp_sext(
              part_im_s5[3]
          );
        end
        if (dp_valid_q[6]) begin
          acc_re_s7 <= first_s6 ? sum_re_ext : acc_re_s7 + sum_re_ext;
          acc_im_s7 <= first_s6 ? sum_im_ext : acc_im_s7 + sum_im_ext;
        end
        if (dp_sub_done_s7) begin
          half_re_s8 <= $signed({{2{acc_re_s7[BZ_ZACC_W-1]}}, acc_re_s7}) >>> dp_exp_q[7];
          half_im_s8 <= $signed({{2{acc_im_s7[BZ_ZACC_W-1]}}, acc_im_s7}) >>> dp_exp_q[7];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_s6 <= 1'b0;
        end else if (dp_valid_q[5]) begin
          first_s6 <= (dp_group_q[5] == 3'd0);
        end
      end

      always @(posedge clk) begin
        if (dp_valid_q[8]) begin
          mf_z_wr_data[gu*BZ_CPLX_W+:BZ_MANT_W] <= dp_sat(inc_re_s8);
          mf_z_wr_data[gu*BZ_CPLX_W+BZ_MANT_W+:BZ_MANT_W] <= dp_sat(inc_im_s8);
        end
      end
    end
  endgenerate

  // z write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_z_wr_en  <= 1'b0;
      mf_z_wr_buf <= {MF_ZBUF_W{1'b0}};
    end else begin
      mf_z_wr_en <= dp_valid_q[8];
      if (dp_valid_q[8]) begin
        mf_z_wr_buf <= dp_zbuf_q[8];
      end
    end
  end

  always @(posedge clk) begin
    if (dp_valid_q[8]) begin
      mf_z_wr_addr <= dp_k_q[8];
    end
  end

endmodule
