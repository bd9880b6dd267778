// Combiner datapath: rescale, sum and format one lockstep beat per cycle.
// Each of the sixteen mantissas of a beat is rounded down to the largest
// exponent of its frame and the four units are summed. G sums become exact
// entries, saturated to 33 bits, collected over the 18 beats of a subcarrier
// for the normalize path, z sums are rounded by the subcarrier's G exponent
// plus one and collected over 4 beats into one z buffer word.
module bz_comb_dp (
    clk,
    rst_n,
    dp_in_valid,
    dp_in_end,
    dp_in_kind_z,
    dp_in_j,
    dp_in_k,
    dp_in_zbuf,
    dp_in_gbuf,
    dp_in_emax,
    dp_in_shift,
    dp_in_data,
    dp_out_end,
    dp_g_busy,
    dp_norm_valid,
    dp_norm_k,
    dp_norm_gd,
    dp_norm_go,
    comb_gexp_rd_en,
    comb_gexp_rd_buf,
    comb_gexp_rd_addr,
    chan_gexp_rd_data,
    comb_z_wr_en,
    comb_z_wr_buf,
    comb_z_wr_addr,
    comb_z_wr_data
);

  `include "bz_defs.vh"
  `include "bz_comb.vh"

  localparam integer NV = BZ_NRU * COMB_NVAL;
  localparam integer NENTRY = BZ_NUSR + BZ_NOFF;
  localparam integer GO_BUS_W = 2 * BZ_NOFF * COMB_G_W;

  input wire clk;
  input wire rst_n;
  input wire dp_in_valid;
  input wire dp_in_end;
  input wire dp_in_kind_z;
  input wire [COMB_J_W-1:0] dp_in_j;
  input wire [COMB_K_W-1:0] dp_in_k;
  input wire [COMB_ZBUF_W-1:0] dp_in_zbuf;
  input wire [COMB_GBUF_W-1:0] dp_in_gbuf;
  input wire [BZ_RU_EXP_W-1:0] dp_in_emax;
  input wire [BZ_NRU*BZ_RU_EXP_W-1:0] dp_in_shift;
  input wire [BZ_NRU*BZ_RU_W-1:0] dp_in_data;
  output wire dp_out_end;
  output wire dp_g_busy;
  output wire dp_norm_valid;
  output wire [COMB_K_W-1:0] dp_norm_k;
  output wire [BZ_NUSR*COMB_G_W-1:0] dp_norm_gd;
  output wire [GO_BUS_W-1:0] dp_norm_go;
  output wire comb_gexp_rd_en;
  output wire [COMB_GBUF_W-1:0] comb_gexp_rd_buf;
  output wire [COMB_K_W-1:0] comb_gexp_rd_addr;
  input wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;
  output wire comb_z_wr_en;
  output wire [COMB_ZBUF_W-1:0] comb_z_wr_buf;
  output wire [COMB_K_W-1:0] comb_z_wr_addr;
  output wire [BZ_Z_W-1:0] comb_z_wr_data;

  function [COMB_G_W-1:0] dp_sat_g;
    input [COMB_WIDE_W-1:0] value;
    reg over;
    reg under;
    begin
      under = value[COMB_WIDE_W-1] && !(&value[COMB_WIDE_W-2:COMB_G_W-1]);
      over  = !value[COMB_WIDE_W-1] && (|value[COMB_WIDE_W-2:COMB_G_W-1]);
      if (over) begin
        dp_sat_g = {1'b0, {(COMB_G_W - 1) {1'b1}}};
      end else if (under) begin
        dp_sat_g = {1'b1, {(COMB_G_W - 1) {1'b0}}};
      end else begin
        dp_sat_g = value[COMB_G_W-1:0];
      end
    end
  endfunction

  function [BZ_MANT_W-1:0] dp_sat_z;
    input [COMB_ZWIDE_W-1:0] value;
    reg over;
    reg under;
    begin
      under = value[COMB_ZWIDE_W-1] && !(&value[COMB_ZWIDE_W-2:BZ_MANT_W-1]);
      over  = !value[COMB_ZWIDE_W-1] && (|value[COMB_ZWIDE_W-2:BZ_MANT_W-1]);
      if (over) begin
        dp_sat_z = {1'b0, {(BZ_MANT_W - 1) {1'b1}}};
      end else if (under) begin
        dp_sat_z = {1'b1, {(BZ_MANT_W - 1) {1'b0}}};
      end else begin
        dp_sat_z = value[BZ_MANT_W-1:0];
      end
    end
  endfunction

  function [COMB_SUM_W-1:0] dp_sext;
    input [COMB_VAL_W-1:0] value;
    begin
      dp_sext = {{(COMB_SUM_W - COMB_VAL_W) {value[COMB_VAL_W-1]}}, value};
    end
  endfunction

  integer idx;
  integer unit;

  // Stage 1: lockstep beat
  reg dp_valid_s1;
  reg dp_end_s1;
  reg dp_kind_z_s1;
  reg [COMB_J_W-1:0] dp_j_s1;
  reg [COMB_K_W-1:0] dp_k_s1;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s1;
  reg [COMB_GBUF_W-1:0] dp_gbuf_s1;
  reg [BZ_RU_EXP_W-1:0] dp_emax_s1;
  reg [BZ_NRU*BZ_RU_EXP_W-1:0] dp_shift_s1;
  reg [BZ_NRU*BZ_RU_W-1:0] dp_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s1 <= 1'b0;
      dp_end_s1   <= 1'b0;
    end else begin
      dp_valid_s1 <= dp_in_valid;
      dp_end_s1   <= dp_in_end;
    end
  end

  always @(posedge clk) begin
    if (dp_in_valid) begin
      dp_kind_z_s1 <= dp_in_kind_z;
      dp_j_s1 <= dp_in_j;
      dp_k_s1 <= dp_in_k;
      dp_zbuf_s1 <= dp_in_zbuf;
      dp_gbuf_s1 <= dp_in_gbuf;
      dp_emax_s1 <= dp_in_emax;
      dp_shift_s1 <= dp_in_shift;
      dp_data_s1 <= dp_in_data;
    end
  end

  // Stage 2: twice each mantissa, shifted right to the frame exponent.
  // Value v of unit r is the 16-bit field v of its 64-bit beat.
  reg dp_valid_s2;
  reg dp_end_s2;
  reg dp_kind_z_s2;
  reg [COMB_J_W-1:0] dp_j_s2;
  reg [COMB_K_W-1:0] dp_k_s2;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s2;
  reg [COMB_GBUF_W-1:0] dp_gbuf_s2;
  reg [BZ_RU_EXP_W-1:0] dp_emax_s2;
  reg [COMB_HALF_W-1:0] dp_half_s2[0:NV-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s2 <= 1'b0;
      dp_end_s2   <= 1'b0;
    end else begin
      dp_valid_s2 <= dp_valid_s1;
      dp_end_s2   <= dp_end_s1;
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s1) begin
      for (unit = 0; unit < BZ_NRU; unit = unit + 1) begin
        for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
          dp_half_s2[unit*COMB_NVAL+idx] <=
              $signed({dp_data_s1[unit*BZ_RU_W+idx*COMB_VAL_W+:COMB_VAL_W], 1'b0}) >>>
              dp_shift_s1[unit*BZ_RU_EXP_W+:BZ_RU_EXP_W];
        end
      end
      dp_kind_z_s2 <= dp_kind_z_s1;
      dp_j_s2 <= dp_j_s1;
      dp_k_s2 <= dp_k_s1;
      dp_zbuf_s2 <= dp_zbuf_s1;
      dp_gbuf_s2 <= dp_gbuf_s1;
      dp_emax_s2 <= dp_emax_s1;
    end
  end

  // z reads the exponent of its subcarrier, which returns with stage 3
  assign comb_gexp_rd_en   = dp_valid_s2 && dp_kind_z_s2;
  assign comb_gexp_rd_buf  = dp_gbuf_s2;
  assign comb_gexp_rd_addr = dp_k_s2;

  // Stage 3: round half up
  reg dp_valid_s3;
  reg dp_end_s3;
  reg dp_kind_z_s3;
  reg [COMB_J_W-1:0] dp_j_s3;
  reg [COMB_K_W-1:0] dp_k_s3;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s3;
  reg [BZ_RU_EXP_W-1:0] dp_emax_s3;
  reg [COMB_VAL_W-1:0] dp_rnd_s3[0:NV-1];
  reg [COMB_HALF_W-1:0] dp_inc_s2[0:NV-1];

  always @(*) begin
    for (idx = 0; idx < NV; idx = idx + 1) begin
      dp_inc_s2[idx] = dp_half_s2[idx] + {{(COMB_HALF_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s3 <= 1'b0;
      dp_end_s3   <= 1'b0;
    end else begin
      dp_valid_s3 <= dp_valid_s2;
      dp_end_s3   <= dp_end_s2;
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s2) begin
      for (idx = 0; idx < NV; idx = idx + 1) begin
        dp_rnd_s3[idx] <= dp_inc_s2[idx][COMB_HALF_W-1:1];
      end
      dp_kind_z_s3 <= dp_kind_z_s2;
      dp_j_s3 <= dp_j_s2;
      dp_k_s3 <= dp_k_s2;
      dp_zbuf_s3 <= dp_zbuf_s2;
      dp_emax_s3 <= dp_emax_s2;
    end
  end

  // Stage 4: sum of the four units, and d = s + 1 - e_max for z
  reg dp_valid_s4;
  reg dp_end_s4;
  reg dp_kind_z_s4;
  reg [COMB_J_W-1:0] dp_j_s4;
  reg [COMB_K_W-1:0] dp_k_s4;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s4;
  reg [BZ_RU_EXP_W-1:0] dp_emax_s4;
  reg [BZ_RU_EXP_W:0] dp_zd_s4;
  reg [COMB_SUM_W-1:0] dp_sum_s4[0:COMB_NVAL-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s4 <= 1'b0;
      dp_end_s4   <= 1'b0;
    end else begin
      dp_valid_s4 <= dp_valid_s3;
      dp_end_s4   <= dp_end_s3;
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s3) begin
      for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
        dp_sum_s4[idx] <= dp_sext(dp_rnd_s3[idx]) + dp_sext(dp_rnd_s3[COMB_NVAL+idx]) +
            dp_sext(dp_rnd_s3[2*COMB_NVAL+idx]) + dp_sext(dp_rnd_s3[3*COMB_NVAL+idx]);
      end
      dp_kind_z_s4 <= dp_kind_z_s3;
      dp_j_s4 <= dp_j_s3;
      dp_k_s4 <= dp_k_s3;
      dp_zbuf_s4 <= dp_zbuf_s3;
      dp_emax_s4 <= dp_emax_s3;
      dp_zd_s4 <= {2'b00, chan_gexp_rd_data} + {{BZ_RU_EXP_W{1'b0}}, 1'b1} - {1'b0, dp_emax_s3};
    end
  end

  // Stage 5: G entries as exact integers, z aligned to the G exponent.
  // The sign of d decides the direction. A left shift saturates here and is
  // kept doubled, so stage 6 rounds both directions with the same add.
  wire dp_zright_s4 = !dp_zd_s4[BZ_RU_EXP_W] && (dp_zd_s4 != {(BZ_RU_EXP_W + 1) {1'b0}});
  wire [BZ_RU_EXP_W-1:0] dp_zleft_s4 = {BZ_RU_EXP_W{1'b0}} - dp_zd_s4[BZ_RU_EXP_W-1:0];

  reg [COMB_WIDE_W-1:0] dp_gwide_s4[0:COMB_NVAL-1];
  reg [COMB_ZWIDE_W-1:0] dp_zwide_s4[0:COMB_NVAL-1];
  reg [COMB_ZHALF_W-1:0] dp_zhalf_d4[0:COMB_NVAL-1];

  always @(*) begin
    for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
      dp_gwide_s4[idx] = {{(COMB_WIDE_W - COMB_SUM_W) {dp_sum_s4[idx][COMB_SUM_W-1]}},
                          dp_sum_s4[idx]} << dp_emax_s4;
      dp_zwide_s4[idx] = {{(COMB_ZWIDE_W - COMB_SUM_W) {dp_sum_s4[idx][COMB_SUM_W-1]}},
                          dp_sum_s4[idx]} << dp_zleft_s4;
      if (dp_zright_s4) begin
        dp_zhalf_d4[idx] = $signed({dp_sum_s4[idx], 1'b0}) >>> dp_zd_s4[BZ_RU_EXP_W-1:0];
      end else begin
        dp_zhalf_d4[idx] = {dp_sat_z(dp_zwide_s4[idx]), 1'b0};
      end
    end
  end

  reg dp_valid_s5;
  reg dp_end_s5;
  reg dp_kind_z_s5;
  reg [COMB_J_W-1:0] dp_j_s5;
  reg [COMB_K_W-1:0] dp_k_s5;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s5;
  reg [COMB_G_W-1:0] dp_g_s5[0:COMB_NVAL-1];
  reg [COMB_ZHALF_W-1:0] dp_zhalf_s5[0:COMB_NVAL-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s5 <= 1'b0;
      dp_end_s5   <= 1'b0;
    end else begin
      dp_valid_s5 <= dp_valid_s4;
      dp_end_s5   <= dp_end_s4;
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s4) begin
      for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
        dp_g_s5[idx] <= dp_sat_g(dp_gwide_s4[idx]);
        dp_zhalf_s5[idx] <= dp_zhalf_d4[idx];
      end
      dp_kind_z_s5 <= dp_kind_z_s4;
      dp_j_s5 <= dp_j_s4;
      dp_k_s5 <= dp_k_s4;
      dp_zbuf_s5 <= dp_zbuf_s4;
    end
  end

  // Stage 6: collect a subcarrier. Beat j of a G frame holds entries 2j and
  // 2j+1 (diagonals first), beat j of a z frame users 2j and 2j+1.
  reg [COMB_ZHALF_W-1:0] dp_zinc_s5[0:COMB_NVAL-1];
  reg [BZ_MANT_W-1:0] dp_zm_s5[0:COMB_NVAL-1];

  always @(*) begin
    for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
      dp_zinc_s5[idx] = dp_zhalf_s5[idx] + {{(COMB_ZHALF_W - 1) {1'b0}}, 1'b1};
      dp_zm_s5[idx]   = dp_zinc_s5[idx][COMB_ZHALF_W-1:1];
    end
  end

  reg [COMB_G_W-1:0] dp_gre_s6[0:NENTRY-1];
  reg [COMB_G_W-1:0] dp_gim_s6[BZ_NUSR:NENTRY-1];
  reg [BZ_Z_W-1:0] dp_zword_s6;
  reg dp_norm_valid_s6;
  reg dp_z_wr_s6;
  reg dp_end_s6;
  reg [COMB_K_W-1:0] dp_k_s6;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s6;

  wire dp_g_beat_s5 = dp_valid_s5 && !dp_kind_z_s5;
  wire dp_z_beat_s5 = dp_valid_s5 && dp_kind_z_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_norm_valid_s6 <= 1'b0;
      dp_z_wr_s6 <= 1'b0;
      dp_end_s6 <= 1'b0;
    end else begin
      dp_norm_valid_s6 <= dp_g_beat_s5 && (dp_j_s5 == COMB_G_JLAST);
      dp_z_wr_s6 <= dp_z_beat_s5 && (dp_j_s5 == COMB_Z_JLAST);
      dp_end_s6 <= dp_end_s5;
    end
  end

  always @(posedge clk) begin
    // Diagonals carry Q = 0, so only their real parts are kept
    for (idx = 0; idx < NENTRY; idx = idx + 1) begin
      if (dp_g_beat_s5 && (dp_j_s5 == idx[COMB_J_W:1])) begin
        dp_gre_s6[idx] <= dp_g_s5[2*(idx%2)];
        if (idx >= BZ_NUSR) begin
          dp_gim_s6[idx] <= dp_g_s5[2*(idx%2)+1];
        end
      end
    end
    for (idx = 0; idx < BZ_NUSR; idx = idx + 1) begin
      if (dp_z_beat_s5 && (dp_j_s5 == idx[COMB_J_W:1])) begin
        dp_zword_s6[idx*BZ_CPLX_W+:BZ_MANT_W] <= dp_zm_s5[2*(idx%2)];
        dp_zword_s6[idx*BZ_CPLX_W+BZ_MANT_W+:BZ_MANT_W] <= dp_zm_s5[2*(idx%2)+1];
      end
    end
    if (dp_valid_s5) begin
      dp_k_s6 <= dp_k_s5;
      dp_zbuf_s6 <= dp_zbuf_s5;
    end
  end

  // Outputs
  reg [BZ_NUSR*COMB_G_W-1:0] dp_gd_bus;
  reg [GO_BUS_W-1:0] dp_go_bus;

  always @(*) begin
    for (idx = 0; idx < BZ_NUSR; idx = idx + 1) begin
      dp_gd_bus[idx*COMB_G_W+:COMB_G_W] = dp_gre_s6[idx];
    end
    for (idx = 0; idx < BZ_NOFF; idx = idx + 1) begin
      dp_go_bus[2*idx*COMB_G_W+:COMB_G_W] = dp_gre_s6[BZ_NUSR+idx];
      dp_go_bus[(2*idx+1)*COMB_G_W+:COMB_G_W] = dp_gim_s6[BZ_NUSR+idx];
    end
  end

  assign dp_norm_valid = dp_norm_valid_s6;
  assign dp_norm_k = dp_k_s6;
  assign dp_norm_gd = dp_gd_bus;
  assign dp_norm_go = dp_go_bus;

  assign comb_z_wr_en = dp_z_wr_s6;
  assign comb_z_wr_buf = dp_zbuf_s6;
  assign comb_z_wr_addr = dp_k_s6;
  assign comb_z_wr_data = dp_zword_s6;
  assign dp_out_end = dp_end_s6;

  assign dp_g_busy = (dp_valid_s1 && !dp_kind_z_s1) || (dp_valid_s2 && !dp_kind_z_s2) ||
      (dp_valid_s3 && !dp_kind_z_s3) || (dp_valid_s4 && !dp_kind_z_s4) || dp_g_beat_s5 ||
      dp_norm_valid_s6;

endmodule
