// Single-delay-feedback butterfly stage of the transform lane.
// The first half of every block of 2D samples goes into the delay line while
// the differences of the block before leave it, and the second half meets its
// partner, leaves as the sum and stores the difference. The lane advances every
// cycle, so a position counter restarted by the frame's first sample is all
// the control a stage needs, and the stage latency is D + 1 whatever the gaps.
module bz_ce_fft_sdf (
    clk,
    rst_n,
    fft_sdf_cfg_on,
    fft_sdf_cfg_log2d,
    fft_sdf_in_first,
    fft_sdf_in_data,
    fft_sdf_out_first,
    fft_sdf_out_data
);
  `include "bz_ce_defs.vh"
  parameter integer IN_W = 22;
  parameter integer DMAX_LOG2 = 7;
  parameter integer ROT = CE_FFT_ROT_NONE;
  parameter integer USE_RAM = 0;

  localparam integer OUT_W = IN_W + 1;
  localparam integer WORD_W = 2 * OUT_W;
  localparam integer DMAX = 1 << DMAX_LOG2;

  // The RAM wrapper builds up to 4096 bits from flops. Lines of 16 to 64
  // words ask for 128 words so that each lands in one register file macro.
  localparam integer RAM_AW = (DMAX_LOG2 < 7) ? 7 : DMAX_LOG2;
  localparam integer POS_W = CE_LOG2NMAX + 1;
  localparam integer LOG2D_W = 3;
  localparam [POS_W-1:0] POS_IDLE = {POS_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire fft_sdf_cfg_on;
  input wire [LOG2D_W-1:0] fft_sdf_cfg_log2d;
  input wire fft_sdf_in_first;
  input wire [2*IN_W-1:0] fft_sdf_in_data;
  output reg fft_sdf_out_first;
  output reg [WORD_W-1:0] fft_sdf_out_data;

  // Position in the frame, held at POS_IDLE once the count runs out
  reg [POS_W-1:0] fft_sdf_pos_q;

  wire [POS_W-1:0] fft_sdf_pos = fft_sdf_in_first ? {POS_W{1'b0}} : fft_sdf_pos_q;
  wire [POS_W-1:0] fft_sdf_delay = {{(POS_W - 1) {1'b0}}, 1'b1} << fft_sdf_cfg_log2d;
  wire [3:0] fft_sdf_phase_bit = {1'b0, fft_sdf_cfg_log2d};
  wire [3:0] fft_sdf_parent_bit = {1'b0, fft_sdf_cfg_log2d} + 4'd1;
  wire [15:0] fft_sdf_pos_ext = {{(16 - POS_W) {1'b0}}, fft_sdf_pos};
  wire fft_sdf_second = fft_sdf_pos_ext[fft_sdf_phase_bit];
  wire fft_sdf_parent = fft_sdf_pos_ext[fft_sdf_parent_bit];

  // The counter runs on past the frame to drain the last block, so the
  // first output is taken only once per frame. Otherwise a larger D after a
  // change of N could meet the old count.
  reg fft_sdf_live_q;

  wire fft_sdf_live = fft_sdf_in_first || fft_sdf_live_q;
  wire fft_sdf_at_first = fft_sdf_live && (fft_sdf_pos == fft_sdf_delay);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_sdf_pos_q  <= POS_IDLE;
      fft_sdf_live_q <= 1'b0;
    end else begin
      if (fft_sdf_pos != POS_IDLE) begin
        fft_sdf_pos_q <= fft_sdf_pos + 1'b1;
      end
      fft_sdf_live_q <= fft_sdf_cfg_on && fft_sdf_live && !fft_sdf_at_first;
    end
  end

  // Butterfly
  wire signed [IN_W-1:0] fft_sdf_x_re = fft_sdf_in_data[0+:IN_W];
  wire signed [IN_W-1:0] fft_sdf_x_im = fft_sdf_in_data[IN_W+:IN_W];
  wire signed [OUT_W-1:0] fft_sdf_b_re = {fft_sdf_x_re[IN_W-1], fft_sdf_x_re};
  wire signed [OUT_W-1:0] fft_sdf_b_im = {fft_sdf_x_im[IN_W-1], fft_sdf_x_im};
  wire [WORD_W-1:0] fft_sdf_partner;
  wire signed [OUT_W-1:0] fft_sdf_a_re = fft_sdf_partner[0+:OUT_W];
  wire signed [OUT_W-1:0] fft_sdf_a_im = fft_sdf_partner[OUT_W+:OUT_W];

  wire fft_sdf_rot_in = (ROT == CE_FFT_ROT_IN_MJ) && fft_sdf_parent;
  wire fft_sdf_rot_diff = (ROT == CE_FFT_ROT_DIFF_PJ) && fft_sdf_parent;

  // -j on the second input is (re, im) -> (im, -re), folded into the adders
  wire signed [OUT_W-1:0] fft_sdf_sum_re = fft_sdf_rot_in ? fft_sdf_a_re + fft_sdf_b_im : fft_sdf_a_re + fft_sdf_b_re;
  wire signed [OUT_W-1:0] fft_sdf_sum_im = fft_sdf_rot_in ? fft_sdf_a_im - fft_sdf_b_re : fft_sdf_a_im + fft_sdf_b_im;
  wire signed [OUT_W-1:0] fft_sdf_dif_re = fft_sdf_rot_in ? fft_sdf_a_re - fft_sdf_b_im : fft_sdf_a_re - fft_sdf_b_re;
  wire signed [OUT_W-1:0] fft_sdf_dif_im = fft_sdf_rot_in ? fft_sdf_a_im + fft_sdf_b_re : fft_sdf_a_im - fft_sdf_b_im;

  // +j on the difference is (re, im) -> (-im, re), so the subtraction is
  // turned around rather than negated afterwards
  wire signed [OUT_W-1:0] fft_sdf_pj_re = fft_sdf_b_im - fft_sdf_a_im;
  wire [WORD_W-1:0] fft_sdf_diff = fft_sdf_rot_diff ? {fft_sdf_dif_re, fft_sdf_pj_re} : {fft_sdf_dif_im, fft_sdf_dif_re};
  wire [WORD_W-1:0] fft_sdf_sum = {fft_sdf_sum_im, fft_sdf_sum_re};
  wire [WORD_W-1:0] fft_sdf_x = {fft_sdf_b_im, fft_sdf_b_re};

  wire [WORD_W-1:0] fft_sdf_store = fft_sdf_second ? fft_sdf_diff : fft_sdf_x;

  // Output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_sdf_out_first <= 1'b0;
    end else if (fft_sdf_cfg_on) begin
      fft_sdf_out_first <= fft_sdf_at_first;
    end else begin
      fft_sdf_out_first <= fft_sdf_in_first;
    end
  end

  always @(posedge clk) begin
    if (!fft_sdf_cfg_on) begin
      fft_sdf_out_data <= fft_sdf_x;
    end else if (fft_sdf_second) begin
      fft_sdf_out_data <= fft_sdf_sum;
    end else begin
      fft_sdf_out_data <= fft_sdf_partner;
    end
  end

  // Delay line
  generate
    if (USE_RAM != 0) begin : g_ram
      // The write is registered and the read word is registered again before
      // the butterfly, so the read is issued two cycles ahead. That needs
      // D >= 4, which every N gives on the stages built this way.
      // The slot counter and both addresses are kept per lane. Without the
      // keep, synthesis merges the equal counters of every lane into one
      // register whose fan-out to all the RAM address pins misses the clock.
      (* keep *) reg [RAM_AW-1:0] fft_sdf_slot_q;
      (* keep *) reg [RAM_AW-1:0] fft_sdf_wr_addr_q;
      (* keep *) reg [RAM_AW-1:0] fft_sdf_rd_addr_q;
      reg [WORD_W-1:0] fft_sdf_store_q;
      reg [WORD_W-1:0] fft_sdf_read_q;
      wire [WORD_W-1:0] fft_sdf_rd_data;

      wire [RAM_AW-1:0] fft_sdf_mask = fft_sdf_delay[RAM_AW-1:0] - 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_sdf_slot_q <= {RAM_AW{1'b0}};
          fft_sdf_wr_addr_q <= {RAM_AW{1'b0}};
          fft_sdf_rd_addr_q <= {RAM_AW{1'b0}};
        end else begin
          fft_sdf_slot_q <= fft_sdf_slot_q + 1'b1;
          fft_sdf_wr_addr_q <= fft_sdf_slot_q & fft_sdf_mask;
          fft_sdf_rd_addr_q <= (fft_sdf_slot_q + {{(RAM_AW - 2) {1'b0}}, 2'd3}) & fft_sdf_mask;
        end
      end

      always @(posedge clk) begin
        fft_sdf_store_q <= fft_sdf_store;
        fft_sdf_read_q  <= fft_sdf_rd_data;
      end

      bz_ram_dp #(
          .WIDTH (WORD_W),
          .DEPTH (1 << RAM_AW),
          .ADDR_W(RAM_AW)
      ) u_delay (
          .clk        (clk),
          .ram_wr_en  (1'b1),
          .ram_wr_addr(fft_sdf_wr_addr_q),
          .ram_wr_data(fft_sdf_store_q),
          .ram_rd_en  (1'b1),
          .ram_rd_addr(fft_sdf_rd_addr_q),
          .ram_rd_data(fft_sdf_rd_data)
      );

      assign fft_sdf_partner = fft_sdf_read_q;

    end else begin : g_shift
      reg [WORD_W-1:0] fft_sdf_line_q[0:DMAX-1];
      reg [WORD_W-1:0] fft_sdf_tap;
      integer tap;
      integer stage;

      always @(posedge clk) begin
        fft_sdf_line_q[0] <= fft_sdf_store;
        for (stage = 1; stage < DMAX; stage = stage + 1) begin
          fft_sdf_line_q[stage] <= fft_sdf_line_q[stage-1];
        end
      end

      always @(*) begin
        fft_sdf_tap = fft_sdf_line_q[DMAX-1];
        for (tap = 0; tap < DMAX_LOG2; tap = tap + 1) begin
          if (fft_sdf_cfg_log2d == tap[LOG2D_W-1:0]) begin
            fft_sdf_tap = fft_sdf_line_q[(1<<tap)-1];
          end
        end
      end

      assign fft_sdf_partner = fft_sdf_tap;
    end
  endgenerate

endmodule
