// Combiner datapath: cut, rescale, sum and format one lockstep beat per cycle.
// Fields are cut from the beat and the one before, since a field may cross a
// beat boundary, and every subcarrier is aligned to the largest of the four
// exponents in its first beat. The four units are summed. G sums become
// exact entries saturated to 33 bits for the normalize path, and z sums are
// rounded by the subcarrier's G exponent plus one and collected over 5 beats
// into one z buffer word.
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

  function [BZ_MANT_W-1:0] dp_sat_zr;
    input [COMB_SUM_W-1:0] value;
    reg over;
    reg under;
    begin
      under = value[COMB_SUM_W-1] && !(&value[COMB_SUM_W-2:BZ_MANT_W-1]);
      over  = !value[COMB_SUM_W-1] && (|value[COMB_SUM_W-2:BZ_MANT_W-1]);
      if (over) begin
        dp_sat_zr = {1'b0, {(BZ_MANT_W - 1) {1'b1}}};
      end else if (under) begin
        dp_sat_zr = {1'b1, {(BZ_MANT_W - 1) {1'b0}}};
      end else begin
        dp_sat_zr = value[BZ_MANT_W-1:0];
      end
    end
  endfunction

  function [COMB_SUM_W-1:0] dp_sext;
    input [COMB_VAL_W-1:0] value;
    begin
      dp_sext = {{(COMB_SUM_W - COMB_VAL_W) {value[COMB_VAL_W-1]}}, value};
    end
  endfunction

  // Subcarrier word fields. G value v is diagonal v below BZ_NUSR, then the
  // real and imaginary parts of the off-diagonals in turn. z value v is the
  // real or imaginary part of user v / 2.
  function integer dp_fstart;
    input integer kind_z;
    input integer value;
    begin
      if (kind_z != 0) begin
        dp_fstart = COMB_ZFIELD_LSB + value * COMB_VAL_W;
      end else if (value < BZ_NUSR) begin
        dp_fstart = COMB_GDIAG_LSB + value * COMB_GDIAG_W;
      end else begin
        dp_fstart = COMB_GOFF_LSB + (value - BZ_NUSR) * COMB_VAL_W;
      end
    end
  endfunction

  function integer dp_fbeat;
    input integer kind_z;
    input integer value;
    begin
      if ((kind_z == 0) && (value < BZ_NUSR)) begin
        dp_fbeat = (dp_fstart(kind_z, value) + COMB_GDIAG_W - 1) / BZ_RU_W;
      end else begin
        dp_fbeat = (dp_fstart(kind_z, value) + COMB_VAL_W - 1) / BZ_RU_W;
      end
    end
  endfunction

  function integer dp_fslot;
    input integer kind_z;
    input integer value;
    integer other;
    begin
      dp_fslot = 0;
      for (other = 0; other < value; other = other + 1) begin
        if (dp_fbeat(kind_z, other) == dp_fbeat(kind_z, value)) begin
          dp_fslot = dp_fslot + 1;
        end
      end
    end
  endfunction

  // Value that ends in a beat at a slot, or the entry count for none
  function integer dp_fvalue;
    input integer kind_z;
    input integer beat;
    input integer slot;
    integer value;
    integer count;
    begin
      count = (kind_z != 0) ? COMB_ZENTRY : COMB_GENTRY;
      dp_fvalue = count;
      for (value = 0; value < count; value = value + 1) begin
        if ((dp_fbeat(kind_z, value) == beat) && (dp_fslot(kind_z, value) == slot)) begin
          dp_fvalue = value;
        end
      end
    end
  endfunction

  integer idx;
  integer unit;
  integer beat;
  genvar gu;
  genvar gs;
  genvar gj;

  // Stage 1: lockstep beat and the beat before it
  reg dp_valid_s1;
  reg dp_end_s1;
  reg dp_kind_z_s1;
  reg [COMB_J_W-1:0] dp_j_s1;
  reg [COMB_K_W-1:0] dp_k_s1;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s1;
  reg [COMB_GBUF_W-1:0] dp_gbuf_s1;
  reg [BZ_NRU*BZ_RU_W-1:0] dp_data_s1;
  reg [BZ_NRU*BZ_RU_W-1:0] dp_prev_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s1 <= 1'b0;
      dp_end_s1   <= 1'b0;
      dp_kind_z_s1 <= 1'b0;
      dp_j_s1 <= {COMB_J_W{1'b0}};
      dp_k_s1 <= {COMB_K_W{1'b0}};
      dp_zbuf_s1 <= {COMB_ZBUF_W{1'b0}};
      dp_gbuf_s1 <= {COMB_GBUF_W{1'b0}};
    end else begin
      dp_valid_s1 <= dp_in_valid;
      dp_end_s1   <= dp_in_end;
      if (dp_in_valid) begin
        dp_kind_z_s1 <= dp_in_kind_z;
        dp_j_s1 <= dp_in_j;
        dp_k_s1 <= dp_in_k;
        dp_zbuf_s1 <= dp_in_zbuf;
        dp_gbuf_s1 <= dp_in_gbuf;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_in_valid) begin
      dp_data_s1 <= dp_in_data;
      dp_prev_s1 <= dp_data_s1;
    end
  end

  // Fields that end in each beat, cut from the beat and the one before. A
  // field never spans more than two beats.
  localparam integer GCAND_W = COMB_GBEATS * COMB_VAL_W;
  localparam integer ZCAND_W = COMB_ZBEATS * COMB_VAL_W;

  wire [NV*GCAND_W-1:0] dp_gcand_s1;
  wire [NV*ZCAND_W-1:0] dp_zcand_s1;

  generate
    for (gu = 0; gu < BZ_NRU; gu = gu + 1) begin : g_unit
      // verilator lint_off UNUSEDSIGNAL
      // No field starts in the low bits of the beat before
      wire [2*BZ_RU_W-1:0] window = {dp_data_s1[gu*BZ_RU_W+:BZ_RU_W],
                                     dp_prev_s1[gu*BZ_RU_W+:BZ_RU_W]};
      // verilator lint_on UNUSEDSIGNAL
      for (gs = 0; gs < COMB_NVAL; gs = gs + 1) begin : g_slot
        for (gj = 0; gj < COMB_GBEATS; gj = gj + 1) begin : g_gbeat
          localparam integer VALUE = dp_fvalue(0, gj, gs);
          localparam integer OFFSET = (VALUE < COMB_GENTRY) ?
              dp_fstart(0, VALUE) - (gj - 1) * BZ_RU_W : 0;
          localparam integer POS = ((gu * COMB_NVAL + gs) * COMB_GBEATS + gj) * COMB_VAL_W;

          if (VALUE >= COMB_GENTRY) begin : g_none
            assign dp_gcand_s1[POS+:COMB_VAL_W] = {COMB_VAL_W{1'b0}};
          end else if (VALUE < BZ_NUSR) begin : g_diag
            assign dp_gcand_s1[POS+:COMB_VAL_W] = {1'b0, window[OFFSET+:COMB_GDIAG_W]};
          end else begin : g_off
            assign dp_gcand_s1[POS+:COMB_VAL_W] = window[OFFSET+:COMB_VAL_W];
          end
        end
        for (gj = 0; gj < COMB_ZBEATS; gj = gj + 1) begin : g_zbeat
          localparam integer VALUE = dp_fvalue(1, gj, gs);
          localparam integer OFFSET = (VALUE < COMB_ZENTRY) ?
              dp_fstart(1, VALUE) - (gj - 1) * BZ_RU_W : 0;
          localparam integer POS = ((gu * COMB_NVAL + gs) * COMB_ZBEATS + gj) * COMB_VAL_W;

          if (VALUE >= COMB_ZENTRY) begin : g_none
            assign dp_zcand_s1[POS+:COMB_VAL_W] = {COMB_VAL_W{1'b0}};
          end else begin : g_part
            assign dp_zcand_s1[POS+:COMB_VAL_W] = window[OFFSET+:COMB_VAL_W];
          end
        end
      end
    end
  endgenerate

  reg [COMB_VAL_W-1:0] dp_field_s1[0:NV-1];

  always @(*) begin
    for (idx = 0; idx < NV; idx = idx + 1) begin
      dp_field_s1[idx] = {COMB_VAL_W{1'b0}};
      if (dp_kind_z_s1) begin
        for (beat = 0; beat < COMB_ZBEATS; beat = beat + 1) begin
          if (dp_j_s1 == beat[COMB_J_W-1:0]) begin
            dp_field_s1[idx] = dp_zcand_s1[(idx*COMB_ZBEATS+beat)*COMB_VAL_W+:COMB_VAL_W];
          end
        end
      end else begin
        for (beat = 0; beat < COMB_GBEATS; beat = beat + 1) begin
          if (dp_j_s1 == beat[COMB_J_W-1:0]) begin
            dp_field_s1[idx] = dp_gcand_s1[(idx*COMB_GBEATS+beat)*COMB_VAL_W+:COMB_VAL_W];
          end
        end
      end
    end
  end

  // Subcarrier exponent E(k) from the first beat of the four units
  reg [COMB_EXP_W-1:0] dp_emax_s1;
  reg [BZ_NRU*COMB_EXP_W-1:0] dp_shift_s1;

  always @(*) begin
    dp_emax_s1 = {COMB_EXP_W{1'b0}};
    for (unit = 0; unit < BZ_NRU; unit = unit + 1) begin
      if (dp_data_s1[unit*BZ_RU_W+:COMB_EXP_W] > dp_emax_s1) begin
        dp_emax_s1 = dp_data_s1[unit*BZ_RU_W+:COMB_EXP_W];
      end
    end
    for (unit = 0; unit < BZ_NRU; unit = unit + 1) begin
      dp_shift_s1[unit*COMB_EXP_W+:COMB_EXP_W] = dp_emax_s1 - dp_data_s1[unit*BZ_RU_W+:COMB_EXP_W];
    end
  end

  // Stage 2: fields, and the shifts of the subcarrier
  reg dp_valid_s2;
  reg dp_end_s2;
  reg dp_kind_z_s2;
  reg [COMB_J_W-1:0] dp_j_s2;
  reg [COMB_K_W-1:0] dp_k_s2;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s2;
  reg [COMB_GBUF_W-1:0] dp_gbuf_s2;
  reg [COMB_EXP_W-1:0] dp_emax_s2;
  reg [BZ_NRU*COMB_EXP_W-1:0] dp_shift_s2;
  reg [COMB_VAL_W-1:0] dp_field_s2[0:NV-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s2 <= 1'b0;
      dp_end_s2   <= 1'b0;
      dp_kind_z_s2 <= 1'b0;
      dp_j_s2 <= {COMB_J_W{1'b0}};
      dp_k_s2 <= {COMB_K_W{1'b0}};
      dp_zbuf_s2 <= {COMB_ZBUF_W{1'b0}};
      dp_gbuf_s2 <= {COMB_GBUF_W{1'b0}};
    end else begin
      dp_valid_s2 <= dp_valid_s1;
      dp_end_s2   <= dp_end_s1;
      if (dp_valid_s1) begin
        dp_kind_z_s2 <= dp_kind_z_s1;
        dp_j_s2 <= dp_j_s1;
        dp_k_s2 <= dp_k_s1;
        dp_zbuf_s2 <= dp_zbuf_s1;
        dp_gbuf_s2 <= dp_gbuf_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s1) begin
      for (idx = 0; idx < NV; idx = idx + 1) begin
        dp_field_s2[idx] <= dp_field_s1[idx];
      end
      if (dp_j_s1 == {COMB_J_W{1'b0}}) begin
        dp_emax_s2  <= dp_emax_s1;
        dp_shift_s2 <= dp_shift_s1;
      end
    end
  end

  // Stage 3: twice each value, shifted right to the common exponent
  reg dp_valid_s3;
  reg dp_end_s3;
  reg dp_kind_z_s3;
  reg [COMB_J_W-1:0] dp_j_s3;
  reg [COMB_K_W-1:0] dp_k_s3;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s3;
  reg [COMB_GBUF_W-1:0] dp_gbuf_s3;
  reg [COMB_EXP_W-1:0] dp_emax_s3;
  reg [COMB_HALF_W-1:0] dp_half_s3[0:NV-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s3 <= 1'b0;
      dp_end_s3   <= 1'b0;
      dp_kind_z_s3 <= 1'b0;
      dp_j_s3 <= {COMB_J_W{1'b0}};
      dp_k_s3 <= {COMB_K_W{1'b0}};
      dp_zbuf_s3 <= {COMB_ZBUF_W{1'b0}};
      dp_gbuf_s3 <= {COMB_GBUF_W{1'b0}};
    end else begin
      dp_valid_s3 <= dp_valid_s2;
      dp_end_s3   <= dp_end_s2;
      if (dp_valid_s2) begin
        dp_kind_z_s3 <= dp_kind_z_s2;
        dp_j_s3 <= dp_j_s2;
        dp_k_s3 <= dp_k_s2;
        dp_zbuf_s3 <= dp_zbuf_s2;
        dp_gbuf_s3 <= dp_gbuf_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s2) begin
      for (unit = 0; unit < BZ_NRU; unit = unit + 1) begin
        for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
          dp_half_s3[unit*COMB_NVAL+idx] <= $signed({dp_field_s2[unit*COMB_NVAL+idx], 1'b0}) >>>
              dp_shift_s2[unit*COMB_EXP_W+:COMB_EXP_W];
        end
      end
      dp_emax_s3 <= dp_emax_s2;
    end
  end

  // z reads the exponent of its subcarrier, which returns with stage 4
  assign comb_gexp_rd_en   = dp_valid_s3 && dp_kind_z_s3;
  assign comb_gexp_rd_buf  = dp_gbuf_s3;
  assign comb_gexp_rd_addr = dp_k_s3;

  // Stage 4: round half up
  reg dp_valid_s4;
  reg dp_end_s4;
  reg dp_kind_z_s4;
  reg [COMB_J_W-1:0] dp_j_s4;
  reg [COMB_K_W-1:0] dp_k_s4;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s4;
  reg [COMB_EXP_W-1:0] dp_emax_s4;
  reg [COMB_VAL_W-1:0] dp_rnd_s4[0:NV-1];
  reg [COMB_HALF_W-1:0] dp_inc_s3[0:NV-1];

  always @(*) begin
    for (idx = 0; idx < NV; idx = idx + 1) begin
      dp_inc_s3[idx] = dp_half_s3[idx] + {{(COMB_HALF_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s4 <= 1'b0;
      dp_end_s4   <= 1'b0;
      dp_kind_z_s4 <= 1'b0;
      dp_j_s4 <= {COMB_J_W{1'b0}};
      dp_k_s4 <= {COMB_K_W{1'b0}};
      dp_zbuf_s4 <= {COMB_ZBUF_W{1'b0}};
    end else begin
      dp_valid_s4 <= dp_valid_s3;
      dp_end_s4   <= dp_end_s3;
      if (dp_valid_s3) begin
        dp_kind_z_s4 <= dp_kind_z_s3;
        dp_j_s4 <= dp_j_s3;
        dp_k_s4 <= dp_k_s3;
        dp_zbuf_s4 <= dp_zbuf_s3;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s3) begin
      for (idx = 0; idx < NV; idx = idx + 1) begin
        dp_rnd_s4[idx] <= dp_inc_s3[idx][COMB_HALF_W-1:1];
      end
      dp_emax_s4 <= dp_emax_s3;
    end
  end

  // Stage 5: sum of the four units, and d = s + 1 - e_max for z
  reg dp_valid_s5;
  reg dp_end_s5;
  reg dp_kind_z_s5;
  reg [COMB_J_W-1:0] dp_j_s5;
  reg [COMB_K_W-1:0] dp_k_s5;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s5;
  reg [COMB_EXP_W-1:0] dp_emax_s5;
  reg [COMB_EXP_W:0] dp_zd_s5;
  reg [COMB_SUM_W-1:0] dp_sum_s5[0:COMB_NVAL-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s5 <= 1'b0;
      dp_end_s5   <= 1'b0;
      dp_kind_z_s5 <= 1'b0;
      dp_j_s5 <= {COMB_J_W{1'b0}};
      dp_k_s5 <= {COMB_K_W{1'b0}};
      dp_zbuf_s5 <= {COMB_ZBUF_W{1'b0}};
    end else begin
      dp_valid_s5 <= dp_valid_s4;
      dp_end_s5   <= dp_end_s4;
      if (dp_valid_s4) begin
        dp_kind_z_s5 <= dp_kind_z_s4;
        dp_j_s5 <= dp_j_s4;
        dp_k_s5 <= dp_k_s4;
        dp_zbuf_s5 <= dp_zbuf_s4;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s4) begin
      for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
        dp_sum_s5[idx] <= dp_sext(dp_rnd_s4[idx]) + dp_sext(dp_rnd_s4[COMB_NVAL+idx]) +
            dp_sext(dp_rnd_s4[2*COMB_NVAL+idx]) + dp_sext(dp_rnd_s4[3*COMB_NVAL+idx]);
      end
      dp_emax_s5 <= dp_emax_s4;
      dp_zd_s5 <= {2'b00, chan_gexp_rd_data} + {{COMB_EXP_W{1'b0}}, 1'b1} - {1'b0, dp_emax_s4};
    end
  end

  // Stage 6: G entries as exact integers, z aligned to the G exponent.
  // The sign of d decides the direction. A left shift saturates here and is
  // kept doubled, so stage 7 rounds both directions with the same add.
  wire dp_zright_s5 = !dp_zd_s5[COMB_EXP_W] && (dp_zd_s5 != {(COMB_EXP_W + 1) {1'b0}});
  wire [COMB_EXP_W-1:0] dp_zleft_s5 = {COMB_EXP_W{1'b0}} - dp_zd_s5[COMB_EXP_W-1:0];

  reg [COMB_WIDE_W-1:0] dp_gwide_s5[0:COMB_NVAL-1];
  reg [COMB_ZWIDE_W-1:0] dp_zwide_s5[0:COMB_NVAL-1];
  reg [BZ_MANT_W-1:0] dp_zleft_sat_s5[0:COMB_NVAL-1];
  reg [COMB_ZHALF_W-1:0] dp_zhalf_d5[0:COMB_NVAL-1];

  always @(*) begin
    for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
      dp_gwide_s5[idx] = {{(COMB_WIDE_W - COMB_SUM_W) {dp_sum_s5[idx][COMB_SUM_W-1]}},
                          dp_sum_s5[idx]} << dp_emax_s5;
      dp_zwide_s5[idx] = {{(COMB_ZWIDE_W - COMB_SUM_W) {dp_sum_s5[idx][COMB_SUM_W-1]}},
                          dp_sum_s5[idx]} << dp_zleft_s5;
      dp_zleft_sat_s5[idx] = dp_sat_z(dp_zwide_s5[idx]);
      if (dp_zright_s5) begin
        dp_zhalf_d5[idx] = $signed({dp_sum_s5[idx], 1'b0}) >>> dp_zd_s5[COMB_EXP_W-1:0];
      end else begin
        dp_zhalf_d5[idx] = {{(COMB_SUM_W - BZ_MANT_W) {dp_zleft_sat_s5[idx][BZ_MANT_W-1]}},
                            dp_zleft_sat_s5[idx], 1'b0};
      end
    end
  end

  reg dp_valid_s6;
  reg dp_end_s6;
  reg dp_kind_z_s6;
  reg [COMB_J_W-1:0] dp_j_s6;
  reg [COMB_K_W-1:0] dp_k_s6;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s6;
  reg [COMB_G_W-1:0] dp_g_s6[0:COMB_NVAL-1];
  reg [COMB_ZHALF_W-1:0] dp_zhalf_s6[0:COMB_NVAL-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s6 <= 1'b0;
      dp_end_s6   <= 1'b0;
      dp_kind_z_s6 <= 1'b0;
      dp_j_s6 <= {COMB_J_W{1'b0}};
      dp_k_s6 <= {COMB_K_W{1'b0}};
      dp_zbuf_s6 <= {COMB_ZBUF_W{1'b0}};
    end else begin
      dp_valid_s6 <= dp_valid_s5;
      dp_end_s6   <= dp_end_s5;
      if (dp_valid_s5) begin
        dp_kind_z_s6 <= dp_kind_z_s5;
        dp_j_s6 <= dp_j_s5;
        dp_k_s6 <= dp_k_s5;
        dp_zbuf_s6 <= dp_zbuf_s5;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_valid_s5) begin
      for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
        dp_g_s6[idx] <= dp_sat_g(dp_gwide_s5[idx]);
        dp_zhalf_s6[idx] <= dp_zhalf_d5[idx];
      end
    end
  end

  // Stage 7: collect a subcarrier. Every value leaves its beat at a fixed
  // slot. z rounds and saturates on the way in.
  reg [COMB_ZHALF_W-1:0] dp_zinc_s6[0:COMB_NVAL-1];
  reg [BZ_MANT_W-1:0] dp_zm_s6[0:COMB_NVAL-1];

  always @(*) begin
    for (idx = 0; idx < COMB_NVAL; idx = idx + 1) begin
      dp_zinc_s6[idx] = dp_zhalf_s6[idx] + {{(COMB_ZHALF_W - 1) {1'b0}}, 1'b1};
      dp_zm_s6[idx]   = dp_sat_zr(dp_zinc_s6[idx][COMB_ZHALF_W-1:1]);
    end
  end

  reg [COMB_G_W-1:0] dp_gent_s7[0:COMB_GENTRY-1];
  reg [BZ_MANT_W-1:0] dp_zent_s7[0:COMB_ZENTRY-1];
  reg dp_norm_valid_s7;
  reg dp_z_wr_s7;
  reg dp_end_s7;
  reg [COMB_K_W-1:0] dp_k_s7;
  reg [COMB_ZBUF_W-1:0] dp_zbuf_s7;

  wire dp_g_beat_s6 = dp_valid_s6 && !dp_kind_z_s6;
  wire dp_z_beat_s6 = dp_valid_s6 && dp_kind_z_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_norm_valid_s7 <= 1'b0;
      dp_z_wr_s7 <= 1'b0;
      dp_end_s7 <= 1'b0;
      dp_k_s7 <= {COMB_K_W{1'b0}};
      dp_zbuf_s7 <= {COMB_ZBUF_W{1'b0}};
    end else begin
      dp_norm_valid_s7 <= dp_g_beat_s6 && (dp_j_s6 == COMB_G_JLAST);
      dp_z_wr_s7 <= dp_z_beat_s6 && (dp_j_s6 == COMB_Z_JLAST);
      dp_end_s7 <= dp_end_s6;
      if (dp_valid_s6) begin
        dp_k_s7 <= dp_k_s6;
        dp_zbuf_s7 <= dp_zbuf_s6;
      end
    end
  end

  generate
    for (gj = 0; gj < COMB_GENTRY; gj = gj + 1) begin : g_gentry
      localparam integer BEAT = dp_fbeat(0, gj);
      localparam integer SLOT = dp_fslot(0, gj);

      always @(posedge clk) begin
        if (dp_g_beat_s6 && (dp_j_s6 == BEAT[COMB_J_W-1:0])) begin
          dp_gent_s7[gj] <= dp_g_s6[SLOT];
        end
      end
    end
    for (gj = 0; gj < COMB_ZENTRY; gj = gj + 1) begin : g_zentry
      localparam integer BEAT = dp_fbeat(1, gj);
      localparam integer SLOT = dp_fslot(1, gj);

      always @(posedge clk) begin
        if (dp_z_beat_s6 && (dp_j_s6 == BEAT[COMB_J_W-1:0])) begin
          dp_zent_s7[gj] <= dp_zm_s6[SLOT];
        end
      end
    end
  endgenerate

  // Outputs
  reg [BZ_NUSR*COMB_G_W-1:0] dp_gd_bus;
  reg [GO_BUS_W-1:0] dp_go_bus;
  reg [BZ_Z_W-1:0] dp_zword;

  always @(*) begin
    for (idx = 0; idx < COMB_ZENTRY; idx = idx + 1) begin
      dp_zword[idx*BZ_MANT_W+:BZ_MANT_W] = dp_zent_s7[idx];
    end
    for (idx = 0; idx < BZ_NUSR; idx = idx + 1) begin
      dp_gd_bus[idx*COMB_G_W+:COMB_G_W] = dp_gent_s7[idx];
    end
    for (idx = 0; idx < 2 * BZ_NOFF; idx = idx + 1) begin
      dp_go_bus[idx*COMB_G_W+:COMB_G_W] = dp_gent_s7[BZ_NUSR+idx];
    end
  end

  assign dp_norm_valid = dp_norm_valid_s7;
  assign dp_norm_k = dp_k_s7;
  assign dp_norm_gd = dp_gd_bus;
  assign dp_norm_go = dp_go_bus;

  assign comb_z_wr_en = dp_z_wr_s7;
  assign comb_z_wr_buf = dp_zbuf_s7;
  assign comb_z_wr_addr = dp_k_s7;
  assign comb_z_wr_data = dp_zword;
  assign dp_out_end = dp_end_s7;

  assign dp_g_busy = (dp_valid_s1 && !dp_kind_z_s1) || (dp_valid_s2 && !dp_kind_z_s2) ||
      (dp_valid_s3 && !dp_kind_z_s3) || (dp_valid_s4 && !dp_kind_z_s4) ||
      (dp_valid_s5 && !dp_kind_z_s5) || dp_g_beat_s6 || dp_norm_valid_s7;

endmodule
