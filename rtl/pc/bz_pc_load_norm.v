// Regularized Gram word of one subcarrier. We scale the exact sums to C4,
// add alpha to the diagonal, take the block exponent s from the largest
// active diagonal, then round every entry by s and saturate it. A masked
// user gets the full-scale diagonal and a zero row, after s is set.
// The input registers hold the sums for the whole pipeline, which is safe
// because subcarriers arrive at least 64 cycles apart.
module bz_pc_load_norm (
    clk,
    rst_n,
    norm_in_valid,
    norm_in_diag,
    norm_in_off,
    norm_in_mask,
    norm_in_alpha,
    norm_busy,
    norm_out_valid,
    norm_out_word
);

  `include "bz_pc_defs.vh"

  localparam integer NORM_ACC_W = 31;
  localparam integer NORM_DIAG_BUS_W = PC_NUSR * NORM_ACC_W;
  localparam integer NORM_OFF_BUS_W = 2 * PC_NOFF * NORM_ACC_W;
  localparam integer NORM_DIAG_W = 32;
  localparam integer NORM_SH_W = 34;
  localparam integer NORM_NVAL = PC_NUSR + 2 * PC_NOFF;
  localparam integer NORM_MANT_TOP = PC_CD_W;
  localparam [PC_C_EXP_W-1:0] NORM_EXP_MAX = 4'd15;
  localparam [PC_CD_W-1:0] NORM_CD_MAX = {PC_CD_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire norm_in_valid;
  input wire [NORM_DIAG_BUS_W-1:0] norm_in_diag;
  input wire [NORM_OFF_BUS_W-1:0] norm_in_off;
  input wire [PC_MASK_W-1:0] norm_in_mask;
  input wire [PC_ALPHA_W-1:0] norm_in_alpha;
  output wire norm_busy;
  output wire norm_out_valid;
  output reg [PC_CWORD_W-1:0] norm_out_word;

  // bitlen(value) - 17, floored at 0
  function [PC_C_EXP_W-1:0] norm_exponent;
    input [NORM_DIAG_W-1:0] value;
    integer bit_idx;
    begin
      norm_exponent = {PC_C_EXP_W{1'b0}};
      for (bit_idx = NORM_MANT_TOP; bit_idx < NORM_DIAG_W; bit_idx = bit_idx + 1) begin
        if (value[bit_idx]) begin
          norm_exponent = (bit_idx + 1 - NORM_MANT_TOP > NORM_EXP_MAX) ? NORM_EXP_MAX :
              bit_idx[PC_C_EXP_W-1:0] + 1'b1 - NORM_MANT_TOP[PC_C_EXP_W-1:0];
        end
      end
    end
  endfunction

  function [NORM_DIAG_W-1:0] norm_umax;
    input [NORM_DIAG_W-1:0] left;
    input [NORM_DIAG_W-1:0] right;
    begin
      norm_umax = (left > right) ? left : right;
    end
  endfunction

  integer idx;
  genvar gi;

  // C4 of the subcarrier, held until the next one
  reg norm_valid_s1;
  reg [NORM_DIAG_W-1:0] norm_diag_s1[0:PC_NUSR-1];
  reg [NORM_OFF_BUS_W-1:0] norm_off_s1;
  reg [PC_MASK_W-1:0] norm_mask_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s1 <= 1'b0;
      norm_mask_s1 <= {PC_MASK_W{1'b0}};
    end else begin
      norm_valid_s1 <= norm_in_valid;
      if (norm_in_valid) begin
        norm_mask_s1 <= norm_in_mask;
      end
    end
  end

  // The diagonal sums are never negative, so their sign bit is dropped
  always @(posedge clk) begin
    if (norm_in_valid) begin
      for (idx = 0; idx < PC_NUSR; idx = idx + 1) begin
        norm_diag_s1[idx] <= {norm_in_diag[idx*NORM_ACC_W+:NORM_ACC_W-1], 2'b00} +
            {{(NORM_DIAG_W - PC_ALPHA_W) {1'b0}}, norm_in_alpha};
      end
      norm_off_s1 <= norm_in_off;
    end
  end

  // Largest active diagonal, two levels of the tree
  wire [NORM_DIAG_W-1:0] norm_active_s1[0:PC_NUSR-1];
  wire [NORM_DIAG_W-1:0] norm_pair_s1[0:3];
  wire [NORM_DIAG_W-1:0] norm_quad_s1[0:1];

  generate
    for (gi = 0; gi < PC_NUSR; gi = gi + 1) begin : g_active
      assign norm_active_s1[gi] = norm_mask_s1[gi] ? norm_diag_s1[gi] : {NORM_DIAG_W{1'b0}};
    end
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_pair
      assign norm_pair_s1[gi] = norm_umax(norm_active_s1[2*gi], norm_active_s1[2*gi+1]);
    end
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_quad
      assign norm_quad_s1[gi] = norm_umax(norm_pair_s1[2*gi], norm_pair_s1[2*gi+1]);
    end
  endgenerate

  reg norm_valid_s2;
  reg [NORM_DIAG_W-1:0] norm_quad0_s2;
  reg [NORM_DIAG_W-1:0] norm_quad1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s2 <= 1'b0;
    end else begin
      norm_valid_s2 <= norm_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (norm_valid_s1) begin
      norm_quad0_s2 <= norm_quad_s1[0];
      norm_quad1_s2 <= norm_quad_s1[1];
    end
  end

  // Block exponent
  reg norm_valid_s3;
  reg [PC_C_EXP_W-1:0] norm_exp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s3 <= 1'b0;
    end else begin
      norm_valid_s3 <= norm_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (norm_valid_s2) begin
      norm_exp_s3 <= norm_exponent(norm_umax(norm_quad0_s2, norm_quad1_s2));
    end
  end

  // 2 C4 shifted right by s, so that the next stage rounds with one add.
  // Values 0 to 7 are the diagonals, then Re and Im of each off-diagonal.
  wire signed [NORM_SH_W-1:0] norm_twice_s3[0:NORM_NVAL-1];

  generate
    for (gi = 0; gi < PC_NUSR; gi = gi + 1) begin : g_twice_diag
      assign norm_twice_s3[gi] = {1'b0, norm_diag_s1[gi], 1'b0};
    end
    for (gi = 0; gi < 2 * PC_NOFF; gi = gi + 1) begin : g_twice_off
      wire [NORM_ACC_W-1:0] sum = norm_off_s1[gi*NORM_ACC_W+:NORM_ACC_W];
      assign norm_twice_s3[PC_NUSR+gi] = {sum, 3'b000};
    end
  endgenerate

  reg norm_valid_s4;
  reg [PC_C_EXP_W-1:0] norm_exp_s4;
  reg signed [NORM_SH_W-1:0] norm_half_s4[0:NORM_NVAL-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s4 <= 1'b0;
    end else begin
      norm_valid_s4 <= norm_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (norm_valid_s3) begin
      for (idx = 0; idx < NORM_NVAL; idx = idx + 1) begin
        norm_half_s4[idx] <= norm_twice_s3[idx] >>> norm_exp_s3;
      end
      norm_exp_s4 <= norm_exp_s3;
    end
  end

  // Round half up, clamp, mask and pack
  reg signed [NORM_SH_W-1:0] norm_inc_s4[0:NORM_NVAL-1];
  reg signed [NORM_SH_W-2:0] norm_rnd_s4[0:NORM_NVAL-1];
  reg [PC_CD_W-1:0] norm_cd_s4[0:PC_NUSR-1];
  reg [PC_CO_W-1:0] norm_co_s4[0:2*PC_NOFF-1];
  reg norm_over;
  reg norm_under;
  integer row;
  integer col;
  integer off;

  always @(*) begin
    for (idx = 0; idx < NORM_NVAL; idx = idx + 1) begin
      norm_inc_s4[idx] = norm_half_s4[idx] + $signed({{(NORM_SH_W - 1) {1'b0}}, 1'b1});
      norm_rnd_s4[idx] = norm_inc_s4[idx][NORM_SH_W-1:1];
    end

    for (idx = 0; idx < PC_NUSR; idx = idx + 1) begin
      if (!norm_mask_s1[idx] || (|norm_rnd_s4[idx][NORM_SH_W-2:PC_CD_W])) begin
        norm_cd_s4[idx] = NORM_CD_MAX;
      end else begin
        norm_cd_s4[idx] = norm_rnd_s4[idx][PC_CD_W-1:0];
      end
    end

    for (idx = 0; idx < 2 * PC_NOFF; idx = idx + 1) begin
      norm_under = norm_rnd_s4[PC_NUSR+idx][NORM_SH_W-2] &&
          !(&norm_rnd_s4[PC_NUSR+idx][NORM_SH_W-3:PC_CO_W-1]);
      norm_over = !norm_rnd_s4[PC_NUSR+idx][NORM_SH_W-2] &&
          (|norm_rnd_s4[PC_NUSR+idx][NORM_SH_W-3:PC_CO_W-1]);
      if (norm_over) begin
        norm_co_s4[idx] = {1'b0, {(PC_CO_W - 1) {1'b1}}};
      end else if (norm_under) begin
        norm_co_s4[idx] = {1'b1, {(PC_CO_W - 1) {1'b0}}};
      end else begin
        norm_co_s4[idx] = norm_rnd_s4[PC_NUSR+idx][PC_CO_W-1:0];
      end
    end

    norm_out_word = {PC_CWORD_W{1'b0}};
    for (idx = 0; idx < PC_NUSR; idx = idx + 1) begin
      norm_out_word[idx*PC_CD_W+:PC_CD_W] = norm_cd_s4[idx];
    end
    off = 0;
    for (row = 0; row < PC_NUSR - 1; row = row + 1) begin
      for (col = row + 1; col < PC_NUSR; col = col + 1) begin
        if (norm_mask_s1[row] && norm_mask_s1[col]) begin
          norm_out_word[PC_C_CO_LSB+2*off*PC_CO_W+:PC_CO_W] = norm_co_s4[2*off];
          norm_out_word[PC_C_CO_LSB+(2*off+1)*PC_CO_W+:PC_CO_W] = norm_co_s4[2*off+1];
        end
        off = off + 1;
      end
    end
    norm_out_word[PC_C_EXP_LSB+:PC_C_EXP_W] = norm_exp_s4;
  end

  assign norm_out_valid = norm_valid_s4;
  assign norm_busy = norm_valid_s1 || norm_valid_s2 || norm_valid_s3 || norm_valid_s4;

endmodule
