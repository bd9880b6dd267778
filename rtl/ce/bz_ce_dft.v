// DFT phase. We take a slot from the IDFT once the output RAM is free, then
// stream 64 frames per lane (g outer, u inner) of N samples each: the user's
// kept taps, zeroed below the noise level or when the user is masked, then
// zeros. The forward lanes give bit-reversed subcarriers, which are rounded to
// Q11.0 and written to the output RAM before the token goes to the output unit.
module bz_ce_dft (
    clk,
    rst_n,
    idft_tok_valid,
    idft_tok_rec,
    dft_tok_ready,
    noise_level,
    idft_tap_wr_en,
    idft_tap_wr_addr,
    idft_tap_wr_data,
    dft_tap_release,
    dft_out_wr_en,
    dft_out_wr_addr,
    dft_out_wr_data,
    out_ram_release,
    dft_sat_inc,
    dft_tok_valid,
    dft_tok_rec,
    out_tok_ready
);
  `include "bz_ce_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire idft_tok_valid;
  input wire [CE_REC_W-1:0] idft_tok_rec;
  output wire dft_tok_ready;
  input wire [CE_LEVEL_W-1:0] noise_level;
  input wire idft_tap_wr_en;
  input wire [CE_TAP_ADDR_W-1:0] idft_tap_wr_addr;
  input wire [CE_NLANE*CE_TAP_WORD_W-1:0] idft_tap_wr_data;
  output reg dft_tap_release;
  output reg dft_out_wr_en;
  output reg [CE_OUT_ADDR_W-1:0] dft_out_wr_addr;
  output reg [CE_NLANE*CE_EST_WORD_W-1:0] dft_out_wr_data;
  input wire out_ram_release;
  output reg [CE_NUSR*CE_SAT_INC_W-1:0] dft_sat_inc;
  output wire dft_tok_valid;
  output wire [CE_REC_W-1:0] dft_tok_rec;
  input wire out_tok_ready;

  localparam integer FRAME_W = 6;
  localparam integer SQ_W = 2 * CE_TAP_W - 1;
  localparam integer POW_W = 2 * CE_TAP_W;
  localparam integer RND_W = CE_XF_W - CE_XF_FRAC + 1;
  localparam integer SHIFT_W = CE_XF_W - CE_TAP_W;
  localparam [FRAME_W-1:0] LAST_FRAME = 6'd63;
  localparam [CE_TAP_ADDR_W-1:0] TAP_STRIDE = CE_L_MAX[CE_TAP_ADDR_W-1:0];
  localparam [CE_IDX_W-1:0] LAST_T_64 = 63;
  localparam [CE_IDX_W-1:0] LAST_T_128 = 127;
  localparam [CE_IDX_W-1:0] LAST_T_256 = 255;
  localparam [CE_OUT_ADDR_W-1:0] LAST_WR_64 = 4095;
  localparam [CE_OUT_ADDR_W-1:0] LAST_WR_128 = 8191;
  localparam [CE_OUT_ADDR_W-1:0] LAST_WR_256 = 16383;

  // Bit reversal of the low n bits of a position
  function [CE_IDX_W-1:0] dft_bitrev;
    input [CE_IDX_W-1:0] position;
    input [1:0] ncode;
    reg [CE_IDX_W-1:0] reversed;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < CE_IDX_W; bit_index = bit_index + 1) begin
        reversed[bit_index] = position[CE_IDX_W-1-bit_index];
      end
      case (ncode)
        CE_N64:  dft_bitrev = reversed >> 2;
        CE_N128: dft_bitrev = reversed >> 1;
        default: dft_bitrev = reversed;
      endcase
    end
  endfunction

  // rnd(x, 5) of one part, saturated to 12 bits, with the saturation flag on top
  function [CE_EST_W:0] dft_round_sat;
    input [CE_XF_W-1:0] part;
    reg [RND_W-1:0] rounded;
    reg over;
    reg under;
    begin
      rounded = {part[CE_XF_W-1], part[CE_XF_W-1:CE_XF_FRAC]} +
          {{(RND_W - 1) {1'b0}}, part[CE_XF_FRAC-1]};
      over = !rounded[RND_W-1] && (|rounded[RND_W-2:CE_EST_W-1]);
      under = rounded[RND_W-1] && !(&rounded[RND_W-2:CE_EST_W-1]);
      if (over) begin
        dft_round_sat = {1'b1, 1'b0, {(CE_EST_W - 1) {1'b1}}};
      end else if (under) begin
        dft_round_sat = {1'b1, 1'b1, {(CE_EST_W - 1) {1'b0}}};
      end else begin
        dft_round_sat = {1'b0, rounded[CE_EST_W-1:0]};
      end
    end
  endfunction

  function [CE_SAT_INC_W-1:0] dft_popcount;
    input [CE_NLANE-1:0] flags;
    integer lane_index;
    begin
      dft_popcount = {CE_SAT_INC_W{1'b0}};
      for (lane_index = 0; lane_index < CE_NLANE; lane_index = lane_index + 1) begin
        dft_popcount = dft_popcount + {{(CE_SAT_INC_W - 1) {1'b0}}, flags[lane_index]};
      end
    end
  endfunction

  genvar lane;

  // Slot ownership and token
  reg dft_oram_free_q;
  reg dft_tok_valid_q;
  reg [CE_REC_W-1:0] dft_rec_q;
  reg [CE_LEVEL_W-1:0] dft_level_q;
  reg dft_run_q;
  wire dft_last_wr;

  wire dft_take = idft_tok_valid && dft_oram_free_q;
  wire dft_take_erased = dft_take && idft_tok_rec[CE_REC_ERASED_BIT];
  wire dft_hand = dft_tok_valid_q && out_tok_ready;

  wire [1:0] dft_ncode = dft_rec_q[CE_REC_NCODE_LSB+:2];
  wire [CE_MASK_W-1:0] dft_mask = dft_rec_q[CE_REC_MASK_LSB+:CE_MASK_W];
  wire [CE_L_W-1:0] dft_len = dft_rec_q[CE_REC_L_LSB+:CE_L_W];
  wire [CE_IDX_W-1:0] dft_last_t = (CE_N256 == dft_ncode) ? LAST_T_256 :
      (CE_N128 == dft_ncode) ? LAST_T_128 : LAST_T_64;

  // Every token, an erased one too, holds the output RAM until the output
  // unit releases it
  assign dft_tok_ready = dft_oram_free_q;
  assign dft_tok_valid = dft_tok_valid_q;
  assign dft_tok_rec   = dft_rec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_oram_free_q <= 1'b1;
      dft_tok_valid_q <= 1'b0;
      dft_rec_q <= {CE_REC_W{1'b0}};
    end else begin
      if (dft_take) begin
        dft_rec_q <= idft_tok_rec;
        dft_oram_free_q <= 1'b0;
      end else if (out_ram_release) begin
        dft_oram_free_q <= 1'b1;
      end
      if (dft_take_erased || dft_last_wr) begin
        dft_tok_valid_q <= 1'b1;
      end else if (dft_hand) begin
        dft_tok_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dft_take) begin
      dft_level_q <= noise_level;
    end
  end

  // Frame sequencer
  reg [CE_IDX_W-1:0] dft_t_q;
  reg [FRAME_W-1:0] dft_frame_q;
  reg [CE_TAP_ADDR_W-1:0] dft_base_q;

  wire dft_frame_end_s0 = dft_t_q == dft_last_t;
  wire dft_slot_end_s0 = dft_frame_end_s0 && (dft_frame_q == LAST_FRAME);
  wire dft_rd_s0 = dft_run_q && (dft_t_q < {2'b00, dft_len});
  wire dft_keep_s0 = dft_rd_s0 && dft_mask[dft_frame_q[2:0]];
  wire dft_last_rd_s0 = dft_rd_s0 && (dft_frame_q == LAST_FRAME) &&
      (dft_t_q == {2'b00, dft_len} - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_run_q <= 1'b0;
      dft_t_q <= {CE_IDX_W{1'b0}};
      dft_frame_q <= {FRAME_W{1'b0}};
      dft_base_q <= {CE_TAP_ADDR_W{1'b0}};
    end else begin
      if (dft_take && !idft_tok_rec[CE_REC_ERASED_BIT]) begin
        dft_run_q <= 1'b1;
        dft_t_q <= {CE_IDX_W{1'b0}};
        dft_frame_q <= {FRAME_W{1'b0}};
        dft_base_q <= {CE_TAP_ADDR_W{1'b0}};
      end else if (dft_run_q) begin
        if (dft_frame_end_s0) begin
          dft_t_q <= {CE_IDX_W{1'b0}};
          dft_frame_q <= dft_frame_q + 1'b1;
          dft_base_q <= dft_base_q + TAP_STRIDE;
        end else begin
          dft_t_q <= dft_t_q + 1'b1;
        end
        if (dft_slot_end_s0) begin
          dft_run_q <= 1'b0;
        end
      end
    end
  end

  // Read request, registered ahead of the RAM
  reg dft_valid_s1;
  reg dft_first_s1;
  reg dft_keep_s1;
  reg dft_rd_en_s1;
  reg dft_last_rd_s1;
  reg [CE_TAP_ADDR_W-1:0] dft_rd_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_valid_s1 <= 1'b0;
      dft_first_s1 <= 1'b0;
      dft_keep_s1 <= 1'b0;
      dft_rd_en_s1 <= 1'b0;
      dft_last_rd_s1 <= 1'b0;
      dft_tap_release <= 1'b0;
    end else begin
      dft_valid_s1 <= dft_run_q;
      dft_first_s1 <= dft_run_q && (dft_t_q == {CE_IDX_W{1'b0}});
      dft_keep_s1 <= dft_keep_s0;
      dft_rd_en_s1 <= dft_rd_s0;
      dft_last_rd_s1 <= dft_last_rd_s0;
      dft_tap_release <= dft_last_rd_s1 || dft_take_erased;
    end
  end

  always @(posedge clk) begin
    dft_rd_addr_s1 <= dft_base_q + {{(CE_TAP_ADDR_W - CE_IDX_W) {1'b0}}, dft_t_q};
  end

  // Tap RAM, shared with the IDFT's write port
  wire dft_tap_ram_en = idft_tap_wr_en || dft_rd_en_s1;
  wire [CE_TAP_ADDR_W-1:0] dft_tap_ram_addr = idft_tap_wr_en ? idft_tap_wr_addr : dft_rd_addr_s1;
  wire [CE_NLANE*CE_TAP_WORD_W-1:0] dft_tap_rd_data;

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_tap_bank
      bz_ram_sp #(
          .WIDTH (CE_TAP_WORD_W),
          .DEPTH (CE_TAP_DEPTH),
          .ADDR_W(CE_TAP_ADDR_W)
      ) u_tap_ram (
          .clk      (clk),
          .ram_en   (dft_tap_ram_en),
          .ram_we   (idft_tap_wr_en),
          .ram_addr (dft_tap_ram_addr),
          .ram_wdata(idft_tap_wr_data[lane*CE_TAP_WORD_W+:CE_TAP_WORD_W]),
          .ram_rdata(dft_tap_rd_data[lane*CE_TAP_WORD_W+:CE_TAP_WORD_W])
      );
    end
  endgenerate

  // Framing pipeline beside the taps
  reg [6:2] dft_valid_q;
  reg [6:2] dft_first_q;
  reg [5:2] dft_keep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_valid_q <= 5'd0;
      dft_first_q <= 5'd0;
      dft_keep_q <= 4'd0;
    end else begin
      dft_valid_q <= {dft_valid_q[5:2], dft_valid_s1};
      dft_first_q <= {dft_first_q[5:2], dft_first_s1};
      dft_keep_q <= {dft_keep_q[4:2], dft_keep_s1};
    end
  end

  // Tap power, threshold and transform input
  wire [CE_NLANE*CE_XF_CPLX_W-1:0] dft_lane_in_s6;

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_thresh
      reg [CE_TAP_WORD_W-1:0] dft_tap_s3;
      reg [CE_TAP_WORD_W-1:0] dft_tap_s4;
      reg [CE_TAP_WORD_W-1:0] dft_tap_s5;
      reg [SQ_W-1:0] dft_re_sq_s4;
      reg [SQ_W-1:0] dft_im_sq_s4;
      reg [POW_W-1:0] dft_pow_s5;
      reg [CE_XF_CPLX_W-1:0] dft_x_s6;

      wire signed [CE_TAP_W-1:0] dft_re_s3 = dft_tap_s3[CE_TAP_W-1:0];
      wire signed [CE_TAP_W-1:0] dft_im_s3 = dft_tap_s3[CE_TAP_WORD_W-1:CE_TAP_W];
      wire [SQ_W-1:0] dft_re_prod_s3 = dft_re_s3 * dft_re_s3;
      wire [SQ_W-1:0] dft_im_prod_s3 = dft_im_s3 * dft_im_s3;
      wire [CE_LEVEL_W-1:0] dft_pow_ext_s5 = {{(CE_LEVEL_W - POW_W) {1'b0}}, dft_pow_s5};
      wire dft_pass_s5 = dft_keep_q[5] && (dft_pow_ext_s5 >= dft_level_q);

      always @(posedge clk) begin
        dft_tap_s3   <= dft_tap_rd_data[lane*CE_TAP_WORD_W+:CE_TAP_WORD_W];

        dft_re_sq_s4 <= dft_re_prod_s3;
        dft_im_sq_s4 <= dft_im_prod_s3;
        dft_tap_s4   <= dft_tap_s3;

        dft_pow_s5   <= {1'b0, dft_re_sq_s4} + {1'b0, dft_im_sq_s4};
        dft_tap_s5   <= dft_tap_s4;

        if (dft_pass_s5) begin
          dft_x_s6 <= {
            dft_tap_s5[CE_TAP_WORD_W-1:CE_TAP_W],
            {SHIFT_W{1'b0}},
            dft_tap_s5[CE_TAP_W-1:0],
            {SHIFT_W{1'b0}}
          };
        end else begin
          dft_x_s6 <= {CE_XF_CPLX_W{1'b0}};
        end
      end

      assign dft_lane_in_s6[lane*CE_XF_CPLX_W+:CE_XF_CPLX_W] = dft_x_s6;
    end
  endgenerate

  // Forward lanes. They run in lockstep, so lane 0's framing serves them all.
  wire [CE_NLANE*CE_XF_CPLX_W-1:0] fft_out_data;
  // verilator lint_off UNUSEDSIGNAL
  wire [CE_NLANE-1:0] fft_out_valid;
  wire [CE_NLANE-1:0] fft_out_first;
  wire [CE_NLANE*CE_IDX_W-1:0] fft_out_index;
  // verilator lint_on UNUSEDSIGNAL

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_lane
      bz_ce_fft #(
          .INVERSE(0)
      ) u_fft (
          .clk          (clk),
          .rst_n        (rst_n),
          .fft_ncode    (dft_ncode),
          .fft_in_valid (dft_valid_q[6]),
          .fft_in_first (dft_first_q[6]),
          .fft_in_data  (dft_lane_in_s6[lane*CE_XF_CPLX_W+:CE_XF_CPLX_W]),
          .fft_out_valid(fft_out_valid[lane]),
          .fft_out_first(fft_out_first[lane]),
          .fft_out_data (fft_out_data[lane*CE_XF_CPLX_W+:CE_XF_CPLX_W]),
          .fft_out_index(fft_out_index[lane*CE_IDX_W+:CE_IDX_W])
      );
    end
  endgenerate

  // Lane outputs and the frame they belong to
  reg dft_valid_o1;
  reg [CE_IDX_W-1:0] dft_index_o1;
  reg [FRAME_W-1:0] dft_frame_o1;
  reg [FRAME_W-1:0] dft_next_frame_q;
  reg [CE_NLANE*CE_XF_CPLX_W-1:0] dft_x_o1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_valid_o1 <= 1'b0;
      dft_index_o1 <= {CE_IDX_W{1'b0}};
      dft_frame_o1 <= {FRAME_W{1'b0}};
      dft_next_frame_q <= {FRAME_W{1'b0}};
    end else begin
      dft_valid_o1 <= fft_out_valid[0];
      dft_index_o1 <= fft_out_index[CE_IDX_W-1:0];
      if (fft_out_valid[0] && fft_out_first[0]) begin
        dft_frame_o1 <= dft_next_frame_q;
      end
      if (dft_take) begin
        dft_next_frame_q <= {FRAME_W{1'b0}};
      end else if (fft_out_valid[0] && fft_out_first[0]) begin
        dft_next_frame_q <= dft_next_frame_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    dft_x_o1 <= fft_out_data;
  end

  // Rounding and saturation
  reg dft_valid_o2;
  reg [CE_OUT_ADDR_W-1:0] dft_addr_o2;
  reg [CE_NLANE*CE_EST_WORD_W-1:0] dft_est_o2;
  reg [CE_NLANE-1:0] dft_sat_o2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_valid_o2 <= 1'b0;
      dft_addr_o2 <= {CE_OUT_ADDR_W{1'b0}};
    end else begin
      dft_valid_o2 <= dft_valid_o1;
      dft_addr_o2 <= {dft_bitrev(dft_index_o1, dft_ncode), dft_frame_o1};
    end
  end

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_round
      wire [CE_EST_W:0] dft_re_o1 = dft_round_sat(dft_x_o1[lane*CE_XF_CPLX_W+:CE_XF_W]);
      wire [CE_EST_W:0] dft_im_o1 = dft_round_sat(dft_x_o1[lane*CE_XF_CPLX_W+CE_XF_W+:CE_XF_W]);

      always @(posedge clk) begin
        dft_est_o2[lane*CE_EST_WORD_W+:CE_EST_WORD_W] <= {
          dft_im_o1[CE_EST_W-1:0], dft_re_o1[CE_EST_W-1:0]
        };
        dft_sat_o2[lane] <= dft_re_o1[CE_EST_W] || dft_im_o1[CE_EST_W];
      end
    end
  endgenerate

  // Output RAM write and saturation counts
  reg [CE_OUT_ADDR_W-1:0] dft_wr_count_q;
  wire [CE_OUT_ADDR_W-1:0] dft_last_wr_index = (CE_N256 == dft_ncode) ? LAST_WR_256 :
      (CE_N128 == dft_ncode) ? LAST_WR_128 : LAST_WR_64;
  wire [CE_SAT_INC_W-1:0] dft_sat_sum_o2 = dft_popcount(dft_sat_o2);

  assign dft_last_wr = dft_out_wr_en && (dft_wr_count_q == dft_last_wr_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_out_wr_en <= 1'b0;
      dft_sat_inc <= {(CE_NUSR * CE_SAT_INC_W) {1'b0}};
      dft_wr_count_q <= {CE_OUT_ADDR_W{1'b0}};
    end else begin
      dft_out_wr_en <= dft_valid_o2;
      dft_sat_inc   <= {(CE_NUSR * CE_SAT_INC_W) {1'b0}};
      if (dft_valid_o2) begin
        dft_sat_inc[dft_addr_o2[2:0]*CE_SAT_INC_W+:CE_SAT_INC_W] <= dft_sat_sum_o2;
      end
      if (dft_take) begin
        dft_wr_count_q <= {CE_OUT_ADDR_W{1'b0}};
      end else if (dft_out_wr_en) begin
        dft_wr_count_q <= dft_wr_count_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    dft_out_wr_addr <= dft_addr_o2;
    dft_out_wr_data <= dft_est_o2;
  end

endmodule
