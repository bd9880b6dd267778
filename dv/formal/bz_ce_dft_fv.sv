// Formal harness of the estimator DFT phase: tap RAM and output RAM ownership,
// one access a cycle on the tap RAM, and a held token
module bz_ce_dft_fv (
    input logic clk,
    input logic rst_n,
    input logic idft_tok_valid,
    input logic [40:0] idft_tok_rec,
    input logic idft_tap_wr_en,
    input logic [11:0] idft_tap_wr_addr,
    input logic out_ram_release,
    input logic out_tok_ready
);

  `include "bz_ce_defs.vh"

  logic dft_tok_ready;
  logic dft_tap_release;
  logic dft_out_wr_en;
  logic [CE_OUT_ADDR_W-1:0] dft_out_wr_addr;
  logic [CE_NLANE*CE_EST_WORD_W-1:0] dft_out_wr_data;
  logic [CE_NUSR*CE_SAT_INC_W-1:0] dft_sat_inc;
  logic dft_tok_valid;
  logic [CE_REC_W-1:0] dft_tok_rec;

  bz_ce_dft dut (
      .clk(clk),
      .rst_n(rst_n),
      .idft_tok_valid(idft_tok_valid),
      .idft_tok_rec(idft_tok_rec),
      .dft_tok_ready(dft_tok_ready),
      .noise_level({CE_LEVEL_W{1'b0}}),
      .idft_tap_wr_en(idft_tap_wr_en),
      .idft_tap_wr_addr(idft_tap_wr_addr),
      .idft_tap_wr_data({(CE_NLANE * CE_TAP_WORD_W) {1'b0}}),
      .dft_tap_release(dft_tap_release),
      .dft_out_wr_en(dft_out_wr_en),
      .dft_out_wr_addr(dft_out_wr_addr),
      .dft_out_wr_data(dft_out_wr_data),
      .out_ram_release(out_ram_release),
      .dft_sat_inc(dft_sat_inc),
      .dft_tok_valid(dft_tok_valid),
      .dft_tok_rec(dft_tok_rec),
      .out_tok_ready(out_tok_ready)
  );

  wire take = idft_tok_valid && dft_tok_ready;
  wire hand = dft_tok_valid && out_tok_ready;
  wire tap_rd = dut.dft_rd_en_s1;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Who holds what: the tap RAM from this phase's take to its release, the
  // slot from the take to the hand-over, the output RAM from the hand-over to
  // the output unit's release
  logic tap_q = 1'b0;
  logic slot_q = 1'b0;
  logic oram_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_q  <= 1'b0;
      slot_q <= 1'b0;
      oram_q <= 1'b0;
    end else begin
      if (take) begin
        tap_q <= 1'b1;
      end else if (dft_tap_release) begin
        tap_q <= 1'b0;
      end
      if (take) begin
        slot_q <= 1'b1;
      end else if (hand) begin
        slot_q <= 1'b0;
      end
      if (hand) begin
        oram_q <= 1'b1;
      end else if (out_ram_release) begin
        oram_q <= 1'b0;
      end
    end
  end

  // Neighbour rules: the IDFT writes taps and offers a token only while this
  // phase does not hold the tap RAM, and holds its offer. The output unit
  // releases only what it holds.
  logic past_ok = 1'b0;
  logic past_in_offer;
  logic [CE_REC_W-1:0] past_in_rec;
  logic past_out_offer;
  logic [CE_REC_W-1:0] past_out_rec;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_in_offer <= idft_tok_valid && !dft_tok_ready;
    past_in_rec <= idft_tok_rec;
    past_out_offer <= dft_tok_valid && !out_tok_ready;
    past_out_rec <= dft_tok_rec;
  end

  wire stepped = past_ok && rst_n;

  // Slot records come from the descriptor queue, whose fields are in range
  wire [1:0] in_ncode = idft_tok_rec[CE_REC_NCODE_LSB+:2];
  wire [CE_L_W-1:0] in_len = idft_tok_rec[CE_REC_L_LSB+:CE_L_W];

  always_comb begin
    if (rst_n) begin
      assume (!idft_tok_valid || (in_ncode <= CE_N256 && in_len != 0 &&
          {2'b00, in_len} <= (CE_L_MAX >> (CE_N256 - in_ncode))));
      assume (!idft_tap_wr_en || !tap_q);
      assume (!idft_tok_valid || !tap_q);
      assume (!out_ram_release || oram_q);
      if (stepped && past_in_offer) begin
        assume (idft_tok_valid && idft_tok_rec == past_in_rec);
      end
    end
  end

  // Induction helpers: the samples issued so far are the writes done plus
  // those still in the pipeline, and the tap RAM goes back after the last read
  wire [CE_REC_W-1:0] rec = dut.dft_rec_q;
  wire erased = rec[CE_REC_ERASED_BIT];
  wire [1:0] ncode = rec[CE_REC_NCODE_LSB+:2];
  wire [CE_L_W-1:0] len = rec[CE_REC_L_LSB+:CE_L_W];
  wire [CE_OUT_ADDR_W:0] frame_len = (CE_OUT_ADDR_W + 1)'(64) << ncode;
  wire [CE_OUT_ADDR_W:0] slot_len = frame_len << 6;
  wire run = dut.dft_run_q;
  wire [CE_IDX_W-1:0] t = dut.dft_t_q;
  wire [5:0] frame = dut.dft_frame_q;
  wire done = dut.dft_tok_valid_q;
  wire [2:0] lane_valid = dut.g_lane[0].u_fft.fft_valid_q;
  wire [3:0] inflight = 4'(dut.dft_valid_s1) + 4'(dut.dft_valid_q[2]) + 4'(dut.dft_valid_q[3]) +
      4'(dut.dft_valid_q[4]) + 4'(dut.dft_valid_q[5]) + 4'(dut.dft_valid_q[6]) +
      4'(lane_valid[0]) + 4'(lane_valid[1]) + 4'(lane_valid[2]) + 4'(dut.dft_valid_o1) +
      4'(dut.dft_valid_o2) + 4'(dft_out_wr_en);
  wire [CE_OUT_ADDR_W:0] issued = (CE_OUT_ADDR_W + 1)'(frame) * frame_len + (CE_OUT_ADDR_W + 1)'(t);
  wire [CE_OUT_ADDR_W:0] counted = {1'b0, dut.dft_wr_count_q} + (CE_OUT_ADDR_W + 1)'(inflight);
  wire reads_quiet = !tap_rd && !dut.dft_last_rd_s1 && !dft_tap_release;

  always_comb begin
    if (rst_n) begin
      h_free: assert (dut.dft_oram_free_q == (!slot_q && !oram_q));
      h_one_holder: assert (!(slot_q && oram_q));
      h_parked: assert (run || (t == 0 && frame == 0));
      if (!slot_q) begin
        h_idle: assert (!run && inflight == 0 && !done && reads_quiet && !tap_q);
      end else if (erased) begin
        h_erased: assert (!run && inflight == 0 && done && tap_q == dft_tap_release &&
            !tap_rd && !dut.dft_last_rd_s1);
      end else begin
        h_range: assert (ncode <= CE_N256 && len != 0 &&
            {2'b00, len} <= (CE_L_MAX >> (CE_N256 - ncode)));
        h_t_range: assert (t <= dut.dft_last_t);
        if (run) begin
          h_run: assert (!done && counted == issued);
          if (tap_q) begin
            h_run_tap: assert (frame != 6'd63 || t < len || dut.dft_last_rd_s1 ||
                dft_tap_release);
          end else begin
            h_run_free: assert (frame == 6'd63 && t > len && reads_quiet);
          end
        end else if (!done) begin
          h_drain: assert (inflight != 0 && counted == slot_len && reads_quiet && !tap_q);
        end else begin
          h_done: assert (inflight == 0 && reads_quiet && !tap_q);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_d_take_free: assert (!take || (!tap_q && !slot_q && !oram_q));
      a_d_tap_read_owned: assert (!tap_rd || (tap_q && slot_q));
      a_d_tap_one_access: assert (!(idft_tap_wr_en && tap_rd));
      a_d_tap_release_owned: assert (!dft_tap_release || tap_q);
      a_d_oram_write_owned: assert (!dft_out_wr_en || (slot_q && !oram_q));
      a_d_offer_owned: assert (!dft_tok_valid || (slot_q && !oram_q));
    end
  end

  always_ff @(posedge clk) begin
    if (stepped && past_out_offer) begin
      a_d_offer_hold: assert (dft_tok_valid && dft_tok_rec == past_out_rec);
    end
  end

endmodule
