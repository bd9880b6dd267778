// Streaming radix-2^2 transform lane, one complex sample per cycle, N = 64,
// 128 or 256. Eight single-delay-feedback butterflies in four pairs, each pair
// followed by a scale and, between pairs, a twiddle. The forward lane (DIF)
// runs its delays from N/2 down and the inverse lane (DIT) from 1 up, and the
// stages that a smaller N does not use pass samples through. A frame's first
// output follows its first input by N + 31 cycles (CE_FFT_LAT_64/128/256),
// whatever the spacing of frames.
module bz_ce_fft (
    clk,
    rst_n,
    fft_ncode,
    fft_in_valid,
    fft_in_first,
    fft_in_data,
    fft_out_valid,
    fft_out_first,
    fft_out_data,
    fft_out_index
);
  `include "bz_ce_defs.vh"
  parameter integer INVERSE = 0;

  localparam integer W = CE_XF_W;
  localparam integer NPOST = CE_NWIN;

  // Delay lines of 16 words and more are register files. In flops nearly
  // every bit of them needed a hold buffer of its own.
  localparam integer RAM_LOG2_MIN = 4;

  input wire clk;
  input wire rst_n;
  input wire [1:0] fft_ncode;
  input wire fft_in_valid;
  input wire fft_in_first;
  input wire [CE_XF_CPLX_W-1:0] fft_in_data;
  output reg fft_out_valid;
  output reg fft_out_first;
  output reg [CE_XF_CPLX_W-1:0] fft_out_data;
  output reg [CE_IDX_W-1:0] fft_out_index;

  // Input registers
  reg [1:0] fft_ncode_q;
  reg fft_first_q;
  reg [CE_XF_CPLX_W-1:0] fft_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_ncode_q <= CE_N64;
      fft_first_q <= 1'b0;
    end else begin
      fft_ncode_q <= fft_ncode;
      fft_first_q <= fft_in_valid && fft_in_first;
    end
  end

  always @(posedge clk) begin
    fft_data_q <= fft_in_data;
  end

  // log2 N, and the frame length for the output counter
  wire [3:0] fft_log2n = (fft_ncode_q == CE_N256) ? 4'd8 : (fft_ncode_q == CE_N128) ? 4'd7 : 4'd6;
  wire [CE_LOG2NMAX:0] fft_size = {{CE_LOG2NMAX{1'b0}}, 1'b1} << fft_log2n;

  // Stage pairs: two butterflies, then the scale and a twiddle
  wire [NPOST:0] fft_pair_first;
  wire [W*2*(NPOST+1)-1:0] fft_pair_data;

  assign fft_pair_first[0] = fft_first_q;
  assign fft_pair_data[0+:2*W] = fft_data_q;

  genvar pair;
  generate
    for (pair = 0; pair < NPOST; pair = pair + 1) begin : g_pair
      localparam integer S0 = 2 * pair;
      localparam integer S1 = 2 * pair + 1;
      localparam integer DMAX_LOG2_0 = (INVERSE != 0) ? S0 : CE_LOG2NMAX - 1 - S0;
      localparam integer DMAX_LOG2_1 = (INVERSE != 0) ? S1 : CE_LOG2NMAX - 1 - S1;
      localparam integer ROT_0 = (INVERSE != 0) ? CE_FFT_ROT_DIFF_PJ : CE_FFT_ROT_NONE;
      localparam integer ROT_1 = (INVERSE != 0) ? CE_FFT_ROT_NONE : CE_FFT_ROT_IN_MJ;
      localparam integer RAM_0 = (DMAX_LOG2_0 >= RAM_LOG2_MIN) ? 1 : 0;
      localparam integer RAM_1 = (DMAX_LOG2_1 >= RAM_LOG2_MIN) ? 1 : 0;

      localparam integer D_SHIFT_0 = (INVERSE != 0) ? CE_LOG2NMAX - S0 : 1 + S0;
      localparam integer D_SHIFT_1 = (INVERSE != 0) ? CE_LOG2NMAX - S1 : 1 + S1;
      localparam integer Q_SHIFT = (INVERSE != 0) ? 6 - 2 * pair : 2 + 2 * pair;
      localparam [4:0] D_OFFSET_0 = D_SHIFT_0[4:0];
      localparam [4:0] D_OFFSET_1 = D_SHIFT_1[4:0];
      localparam [2:0] Q_OFFSET = Q_SHIFT[2:0];

      // Delay of each stage at this N: N / 2^(s+1) forward, N / 2^(8-s)
      // inverse, and the stage is bypassed where that is below 1
      wire [4:0] log2d_0 = {1'b0, fft_log2n} - D_OFFSET_0;
      wire [4:0] log2d_1 = {1'b0, fft_log2n} - D_OFFSET_1;
      wire on_0 = (log2d_0[4:3] == 2'b00);
      wire on_1 = (log2d_1[4:3] == 2'b00);

      // Twiddle length L = N / 4^pair forward, N / 4^(2-pair) inverse, given as
      // log2(L/4), modulo 8 because it is never negative where it is used
      wire [2:0] log2q = fft_log2n[2:0] - Q_OFFSET;

      // Only the last forward pair at N = 128 (a radix-2 stage) and the
      // bypassed pairs at N = 64 skip the halving
      wire halve = (INVERSE != 0) ? on_0 || on_1 : on_0 && on_1;

      wire first_0;
      wire first_1;
      wire [2*(W+1)-1:0] data_0;
      wire [2*(W+2)-1:0] data_1;

      bz_ce_fft_sdf #(
          .IN_W     (W),
          .DMAX_LOG2(DMAX_LOG2_0),
          .ROT      (ROT_0),
          .USE_RAM  (RAM_0)
      ) u_sdf_0 (
          .clk              (clk),
          .rst_n            (rst_n),
          .fft_sdf_cfg_on   (on_0),
          .fft_sdf_cfg_log2d(log2d_0[2:0]),
          .fft_sdf_in_first (fft_pair_first[pair]),
          .fft_sdf_in_data  (fft_pair_data[2*W*pair+:2*W]),
          .fft_sdf_out_first(first_0),
          .fft_sdf_out_data (data_0)
      );

      bz_ce_fft_sdf #(
          .IN_W     (W + 1),
          .DMAX_LOG2(DMAX_LOG2_1),
          .ROT      (ROT_1),
          .USE_RAM  (RAM_1)
      ) u_sdf_1 (
          .clk              (clk),
          .rst_n            (rst_n),
          .fft_sdf_cfg_on   (on_1),
          .fft_sdf_cfg_log2d(log2d_1[2:0]),
          .fft_sdf_in_first (first_0),
          .fft_sdf_in_data  (data_0),
          .fft_sdf_out_first(first_1),
          .fft_sdf_out_data (data_1)
      );

      bz_ce_fft_post #(
          .IN_W   (W + 2),
          .HAS_TW ((pair < NPOST - 1) ? 1 : 0),
          .INVERSE(INVERSE)
      ) u_post (
          .clk               (clk),
          .rst_n             (rst_n),
          .fft_post_cfg_halve(halve),
          .fft_post_cfg_log2q(log2q),
          .fft_post_in_first (first_1),
          .fft_post_in_data  (data_1),
          .fft_post_out_first(fft_pair_first[pair+1]),
          .fft_post_out_data (fft_pair_data[2*W*(pair+1)+:2*W])
      );
    end
  endgenerate

  // Output: N valid cycles from the first, with the position
  reg fft_run_q;
  reg [CE_LOG2NMAX:0] fft_next_q;

  wire fft_last_first = fft_pair_first[NPOST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_run_q <= 1'b0;
      fft_next_q <= {(CE_LOG2NMAX + 1) {1'b0}};
      fft_out_valid <= 1'b0;
      fft_out_first <= 1'b0;
      fft_out_index <= {CE_IDX_W{1'b0}};
    end else begin
      fft_out_valid <= fft_last_first || fft_run_q;
      fft_out_first <= fft_last_first;
      if (fft_last_first) begin
        fft_out_index <= {CE_IDX_W{1'b0}};
        fft_next_q <= {{CE_LOG2NMAX{1'b0}}, 1'b1};
        fft_run_q <= 1'b1;
      end else if (fft_run_q) begin
        fft_out_index <= fft_next_q[CE_IDX_W-1:0];
        fft_next_q <= fft_next_q + 1'b1;
        fft_run_q <= (fft_next_q + 1'b1 != fft_size);
      end
    end
  end

  always @(posedge clk) begin
    fft_out_data <= fft_pair_data[2*W*NPOST+:2*W];
  end

endmodule
