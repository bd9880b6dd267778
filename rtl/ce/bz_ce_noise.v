// Noise unit. We add the eight noise-tap powers of every valid cycle in a
// pipelined tree into an exact 52-bit sum, then derive the slot's noise_var
// and threshold level a fixed number of cycles after the IDFT's last-power
// pulse, push the status entry and hold the level until the DFT takes the
// token. An erased slot goes through the same steps and reports zeros.
module bz_ce_noise (
    clk,
    rst_n,
    idft_noise_start,
    idft_noise_rec,
    idft_noise_valid,
    idft_noise_power,
    idft_noise_last,
    idft_tok_valid,
    dft_tok_ready,
    noise_stat_push,
    noise_stat_data,
    noise_level,
    noise_level_valid
);
  `include "bz_ce_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire idft_noise_start;
  input wire [CE_REC_W-1:0] idft_noise_rec;
  input wire idft_noise_valid;
  input wire [CE_NLANE*CE_POW_W-1:0] idft_noise_power;
  input wire idft_noise_last;
  input wire idft_tok_valid;
  input wire dft_tok_ready;
  output reg noise_stat_push;
  output reg [CE_STAT_W-1:0] noise_stat_data;
  output reg [CE_LEVEL_W-1:0] noise_level;
  output reg noise_level_valid;

  localparam integer PAIR_W = CE_POW_W + 1;
  localparam integer QUAD_W = CE_POW_W + 2;
  localparam integer CYCLE_W = CE_POW_W + 3;
  localparam integer LO_W = CE_NSUM_W / 2;
  localparam integer HI_W = CE_NSUM_W - LO_W;
  localparam integer PROD_W = CE_NSUM_W + CE_T_W;
  localparam integer PROD_LO_W = PROD_W / 2;
  localparam integer PROD_HI_W = PROD_W - PROD_LO_W;
  localparam integer SHIFT_W = 5;
  localparam integer VAR_SHIFT_MIN = 8;
  localparam integer VAR_W = CE_NSUM_W - VAR_SHIFT_MIN;
  localparam integer STEP_INIT = 1;
  localparam integer STEP_LEVEL = STEP_INIT + CE_T_W + 2;
  localparam integer STEP_PUSH = STEP_LEVEL + 1;
  localparam [SHIFT_W-1:0] LEVEL_SHIFT_BASE = 13;
  localparam [CE_NV_W-1:0] NV_MAX = {CE_NV_W{1'b1}};
  localparam [CE_NV_W-1:0] NV_MIN = 1;

  // Slot fields
  reg noise_erased_q;
  reg [CE_TAG_W-1:0] noise_tag_q;
  reg [CE_T_W-1:0] noise_factor_q;
  reg [SHIFT_W-1:0] noise_var_shift_q;
  reg [SHIFT_W-1:0] noise_level_shift_q;

  wire [CE_M_W-1:0] noise_in_m = idft_noise_rec[CE_REC_M_LSB+:CE_M_W];
  wire noise_in_half = (idft_noise_rec[CE_REC_NCODE_LSB+:2] == CE_N128);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_erased_q <= 1'b0;
      noise_tag_q <= {CE_TAG_W{1'b0}};
    end else if (idft_noise_start) begin
      noise_erased_q <= idft_noise_rec[CE_REC_ERASED_BIT];
      noise_tag_q <= idft_noise_rec[CE_REC_TAG_LSB+:CE_TAG_W];
    end
  end

  always @(posedge clk) begin
    if (idft_noise_start) begin
      noise_factor_q <= idft_noise_rec[CE_REC_T_LSB+:CE_T_W];
      noise_var_shift_q <= {2'b00, noise_in_m} + 5'd1 - {4'b0000, noise_in_half};
      noise_level_shift_q <= LEVEL_SHIFT_BASE + {2'b00, noise_in_m};
    end
  end

  // Adder tree
  reg noise_valid_s1;
  reg noise_valid_s2;
  reg noise_valid_s3;
  reg noise_last_s1;
  reg noise_last_s2;
  reg noise_last_s3;
  reg [4*PAIR_W-1:0] noise_pair_s1;
  reg [2*QUAD_W-1:0] noise_quad_s2;
  reg [CYCLE_W-1:0] noise_cycle_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid_s1 <= 1'b0;
      noise_valid_s2 <= 1'b0;
      noise_valid_s3 <= 1'b0;
      noise_last_s1  <= 1'b0;
      noise_last_s2  <= 1'b0;
      noise_last_s3  <= 1'b0;
    end else begin
      noise_valid_s1 <= idft_noise_valid;
      noise_valid_s2 <= noise_valid_s1;
      noise_valid_s3 <= noise_valid_s2;
      noise_last_s1  <= idft_noise_last;
      noise_last_s2  <= noise_last_s1;
      noise_last_s3  <= noise_last_s2;
    end
  end

  genvar pair;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      always @(posedge clk) begin
        if (idft_noise_valid) begin
          noise_pair_s1[pair*PAIR_W+:PAIR_W] <=
              {1'b0, idft_noise_power[2*pair*CE_POW_W+:CE_POW_W]} +
              {1'b0, idft_noise_power[(2*pair+1)*CE_POW_W+:CE_POW_W]};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (noise_valid_s1) begin
      noise_quad_s2[0+:QUAD_W] <= {1'b0, noise_pair_s1[0+:PAIR_W]} +
          {1'b0, noise_pair_s1[PAIR_W+:PAIR_W]};
      noise_quad_s2[QUAD_W+:QUAD_W] <= {1'b0, noise_pair_s1[2*PAIR_W+:PAIR_W]} +
          {1'b0, noise_pair_s1[3*PAIR_W+:PAIR_W]};
    end
    if (noise_valid_s2) begin
      noise_cycle_s3 <= {1'b0, noise_quad_s2[0+:QUAD_W]} + {1'b0, noise_quad_s2[QUAD_W+:QUAD_W]};
    end
  end

  // Slot sum, split in two halves with the carry a cycle behind
  reg [LO_W-1:0] noise_sum_lo_q;
  reg [HI_W-1:0] noise_sum_hi_q;
  reg noise_sum_carry_q;
  wire [CYCLE_W-1:0] noise_add = noise_valid_s3 ? noise_cycle_s3 : {CYCLE_W{1'b0}};
  wire [LO_W:0] noise_sum_lo_next = {1'b0, noise_sum_lo_q} + {1'b0, noise_add[LO_W-1:0]};
  wire [CE_NSUM_W-1:0] noise_sum = {noise_sum_hi_q, noise_sum_lo_q};

  always @(posedge clk) begin
    if (idft_noise_start) begin
      noise_sum_lo_q <= {LO_W{1'b0}};
      noise_sum_hi_q <= {HI_W{1'b0}};
      noise_sum_carry_q <= 1'b0;
    end else begin
      noise_sum_lo_q <= noise_sum_lo_next[LO_W-1:0];
      noise_sum_carry_q <= noise_sum_lo_next[LO_W];
      noise_sum_hi_q <= noise_sum_hi_q +
          {{(HI_W - CYCLE_W + LO_W) {1'b0}}, noise_add[CYCLE_W-1:LO_W]} +
          {{(HI_W - 1) {1'b0}}, noise_sum_carry_q};
    end
  end

  // Finishing steps after the last power, a fixed count
  reg [STEP_PUSH:0] noise_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_step_q <= {(STEP_PUSH + 1) {1'b0}};
    end else begin
      noise_step_q <= {noise_step_q[STEP_PUSH-1:0], noise_last_s3};
    end
  end

  // noise_var = clamp(rnd(Sn, 10 + m - h), 1, 65535)
  // We shift by 9 + m - h (8 fixed, noise_var_shift_q more), then halve and
  // add the bit shifted out, which avoids a 52-bit add of the rounding constant.
  reg [  VAR_W-1:0] noise_var_shift_s1;
  reg [  VAR_W-1:0] noise_var_round_s2;
  reg [CE_NV_W-1:0] noise_var_s3;

  always @(posedge clk) begin
    if (noise_step_q[STEP_INIT]) begin
      noise_var_shift_s1 <= noise_sum[CE_NSUM_W-1:VAR_SHIFT_MIN] >> noise_var_shift_q;
    end
    if (noise_step_q[STEP_INIT+1]) begin
      noise_var_round_s2 <= (noise_var_shift_s1 >> 1) +
          {{(VAR_W - 1) {1'b0}}, noise_var_shift_s1[0]};
    end
    if (noise_step_q[STEP_INIT+2]) begin
      if (|noise_var_round_s2[VAR_W-1:CE_NV_W]) begin
        noise_var_s3 <= NV_MAX;
      end else if (noise_var_round_s2[CE_NV_W-1:0] == {CE_NV_W{1'b0}}) begin
        noise_var_s3 <= NV_MIN;
      end else begin
        noise_var_s3 <= noise_var_round_s2[CE_NV_W-1:0];
      end
    end
  end

  // level = floor(T Sn / 2^(13 + m)), one bit of T a cycle, halves as above
  reg [PROD_W-1:0] noise_addend_q;
  reg [CE_T_W-1:0] noise_bits_q;
  reg [PROD_LO_W-1:0] noise_prod_lo_q;
  reg [PROD_HI_W-1:0] noise_prod_hi_q;
  reg noise_prod_carry_q;
  reg [CE_LEVEL_W-1:0] noise_level_s1;
  wire [PROD_W-1:0] noise_term = noise_bits_q[0] ? noise_addend_q : {PROD_W{1'b0}};
  wire [PROD_LO_W:0] noise_prod_lo_next = {1'b0, noise_prod_lo_q} +
      {1'b0, noise_term[PROD_LO_W-1:0]};
  wire [PROD_W-1:0] noise_prod = {noise_prod_hi_q, noise_prod_lo_q};
  // T Sn / 2^13 fits the level's 47 bits, so the top of the shifted product is 0
  // verilator lint_off UNUSEDSIGNAL
  wire [PROD_W-1:0] noise_prod_shifted = noise_prod >> noise_level_shift_q;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (noise_step_q[STEP_INIT]) begin
      noise_addend_q <= {{CE_T_W{1'b0}}, noise_sum};
      noise_bits_q <= noise_factor_q;
      noise_prod_lo_q <= {PROD_LO_W{1'b0}};
      noise_prod_hi_q <= {PROD_HI_W{1'b0}};
      noise_prod_carry_q <= 1'b0;
    end else begin
      noise_addend_q <= noise_addend_q << 1;
      noise_bits_q <= noise_bits_q >> 1;
      noise_prod_lo_q <= noise_prod_lo_next[PROD_LO_W-1:0];
      noise_prod_carry_q <= noise_prod_lo_next[PROD_LO_W];
      noise_prod_hi_q <= noise_prod_hi_q + noise_term[PROD_W-1:PROD_LO_W] +
          {{(PROD_HI_W - 1) {1'b0}}, noise_prod_carry_q};
    end
    if (noise_step_q[STEP_LEVEL]) begin
      noise_level_s1 <= noise_prod_shifted[CE_LEVEL_W-1:0];
    end
  end

  // Status push and level
  // An erased slot adds no powers, so its level is 0 already, but noise_var
  // would clamp to 1 and is forced to 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_stat_push <= 1'b0;
      noise_stat_data <= {CE_STAT_W{1'b0}};
      noise_level <= {CE_LEVEL_W{1'b0}};
      noise_level_valid <= 1'b0;
    end else begin
      noise_stat_push <= noise_step_q[STEP_PUSH];
      if (noise_step_q[STEP_PUSH]) begin
        noise_stat_data <= {
          noise_erased_q, noise_tag_q, noise_erased_q ? {CE_NV_W{1'b0}} : noise_var_s3
        };
        noise_level <= noise_level_s1;
        noise_level_valid <= 1'b1;
      end else if (idft_tok_valid && dft_tok_ready) begin
        noise_level_valid <= 1'b0;
      end
    end
  end

endmodule
