// Formal harness of the estimator IDFT phase: tap RAM and pilot RAM ownership,
// the status FIFO room in the cycle before the start and a held token. With
// CE_FV_NOISE the noise unit runs beside it and a status FIFO level is kept, to
// show that no status push ever finds the FIFO full.
module bz_ce_idft_fv (
    input logic clk,
    input logic rst_n,
    input logic in_tok_valid,
    input logic [40:0] in_tok_rec,
    input logic ctrl_stat_room,
    input logic dft_tap_release,
    input logic noise_level_free,
    input logic stat_pop,
    input logic dft_tok_ready
);

  `include "bz_ce_defs.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ERASE = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;

  logic idft_tok_ready;
  logic idft_pil_rd_en;
  logic [CE_PIL_ADDR_W-1:0] idft_pil_rd_addr;
  logic idft_pil_release;
  logic idft_tap_wr_en;
  logic [CE_TAP_ADDR_W-1:0] idft_tap_wr_addr;
  logic [CE_NLANE*CE_TAP_WORD_W-1:0] idft_tap_wr_data;
  logic idft_noise_start;
  logic [CE_REC_W-1:0] idft_noise_rec;
  logic idft_noise_valid;
  logic [CE_NLANE*CE_POW_W-1:0] idft_noise_power;
  logic idft_noise_last;
  logic idft_tok_valid;
  logic [CE_REC_W-1:0] idft_tok_rec;
  logic noise_level_valid;

  bz_ce_idft dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_tok_valid(in_tok_valid),
      .in_tok_rec(in_tok_rec),
      .idft_tok_ready(idft_tok_ready),
      .ctrl_stat_room(ctrl_stat_room),
      .idft_pil_rd_en(idft_pil_rd_en),
      .idft_pil_rd_addr(idft_pil_rd_addr),
      .in_pil_rd_a({(CE_NLANE * CE_PIL_WORD_W) {1'b0}}),
      .in_pil_rd_b({(CE_NLANE * CE_PIL_WORD_W) {1'b0}}),
      .idft_pil_release(idft_pil_release),
      .idft_tap_wr_en(idft_tap_wr_en),
      .idft_tap_wr_addr(idft_tap_wr_addr),
      .idft_tap_wr_data(idft_tap_wr_data),
      .dft_tap_release(dft_tap_release),
      .idft_noise_start(idft_noise_start),
      .idft_noise_rec(idft_noise_rec),
      .idft_noise_valid(idft_noise_valid),
      .idft_noise_power(idft_noise_power),
      .idft_noise_last(idft_noise_last),
      .noise_level_valid(noise_level_valid),
      .idft_tok_valid(idft_tok_valid),
      .idft_tok_rec(idft_tok_rec),
      .dft_tok_ready(dft_tok_ready)
  );

`ifdef CE_FV_NOISE
  logic noise_stat_push;
  logic [CE_STAT_W-1:0] noise_stat_data;
  logic [CE_LEVEL_W-1:0] noise_level;

  bz_ce_noise noise (
      .clk(clk),
      .rst_n(rst_n),
      .idft_noise_start(idft_noise_start),
      .idft_noise_rec(idft_noise_rec),
      .idft_noise_valid(idft_noise_valid),
      .idft_noise_power(idft_noise_power),
      .idft_noise_last(idft_noise_last),
      .idft_tok_valid(idft_tok_valid),
      .dft_tok_ready(dft_tok_ready),
      .noise_stat_push(noise_stat_push),
      .noise_stat_data(noise_stat_data),
      .noise_level(noise_level),
      .noise_level_valid(noise_level_valid)
  );

  // Status FIFO level as the control unit keeps it: a push and a pop in one
  // cycle both count, a pop of an empty FIFO is ignored
  logic [2:0] stat_level_q;
  wire stat_popped = stat_pop && stat_level_q != 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_level_q <= 3'd0;
    end else begin
      stat_level_q <= stat_level_q + 3'(noise_stat_push) - 3'(stat_popped);
    end
  end

  always_comb begin
    assume (ctrl_stat_room == (stat_level_q != 3'd4));
  end
`else
  assign noise_level_valid = noise_level_free;
`endif

  wire take = in_tok_valid && idft_tok_ready;
  wire hand = idft_tok_valid && dft_tok_ready;
  wire take_erased = in_tok_rec[CE_REC_ERASED_BIT];

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Who holds what: the slot from the take to the hand-over, the tap RAM at
  // the DFT phase from the hand-over to its release, the pilot RAMs from the
  // take of a slot that is not erased to the pilot release
  logic phase_q = 1'b0;
  logic tap_at_dft_q = 1'b0;
  logic pil_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      tap_at_dft_q <= 1'b0;
      pil_q <= 1'b0;
    end else begin
      if (take) begin
        phase_q <= 1'b1;
      end else if (hand) begin
        phase_q <= 1'b0;
      end
      if (hand) begin
        tap_at_dft_q <= 1'b1;
      end else if (dft_tap_release) begin
        tap_at_dft_q <= 1'b0;
      end
      if (take && !take_erased) begin
        pil_q <= 1'b1;
      end else if (idft_pil_release) begin
        pil_q <= 1'b0;
      end
    end
  end

  // Neighbour rules: the ingress holds its offer and sends records from the
  // descriptor queue, whose fields are in range. The DFT phase releases the
  // tap RAM only while it holds it.
  wire [1:0] in_ncode = in_tok_rec[CE_REC_NCODE_LSB+:2];
  wire [CE_L_W-1:0] in_len = in_tok_rec[CE_REC_L_LSB+:CE_L_W];
  wire [CE_M_W-1:0] in_m = in_tok_rec[CE_REC_M_LSB+:CE_M_W];
  wire [CE_IDX_W:0] in_quarter = (CE_IDX_W + 1)'(16) << in_ncode;

  logic past_ok = 1'b0;
  logic past_in_offer;
  logic [CE_REC_W-1:0] past_in_rec;
  logic past_out_offer;
  logic [CE_REC_W-1:0] past_out_rec;
  logic past_room;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_room <= ctrl_stat_room;
    past_in_offer <= in_tok_valid && !idft_tok_ready;
    past_in_rec <= in_tok_rec;
    past_out_offer <= idft_tok_valid && !dft_tok_ready;
    past_out_rec <= idft_tok_rec;
  end

  wire stepped = past_ok && rst_n;

  always_comb begin
    if (rst_n) begin
      assume (!in_tok_valid || (in_ncode <= CE_N256 && in_len != 0 && in_m <= CE_M_MAX &&
          (CE_IDX_W + 1)'(in_len) + ((CE_IDX_W + 1)'(1) << in_m) <= in_quarter));
      assume (!dft_tap_release || tap_at_dft_q);
      if (stepped && past_in_offer) begin
        assume (in_tok_valid && in_tok_rec == past_in_rec);
      end
    end
  end

  // Induction helpers. A ghost count runs from the take of a slot that is not
  // erased, so sample n of the slot is issued at count n and sits k stages
  // down the read, lane and tap pipeline at count n + k.
  wire [2:0] state = dut.idft_state_q;
  wire [CE_REC_W-1:0] rec = dut.idft_rec_q;
  wire erased = rec[CE_REC_ERASED_BIT];
  wire [1:0] ncode = rec[CE_REC_NCODE_LSB+:2];
  wire [CE_L_W-1:0] len = rec[CE_REC_L_LSB+:CE_L_W];
  wire [CE_M_W-1:0] noise_m = rec[CE_REC_M_LSB+:CE_M_W];
  wire [3:0] log_n = 4'd6 + 4'(ncode);
  wire [12:0] frame_len = 13'd64 << ncode;
  wire [12:0] slot_len = frame_len << 4;
  wire [2:0] lane_valid = dut.g_lane[0].u_fft.fft_valid_q;
  wire [2:0] lane_first = dut.g_lane[0].u_fft.fft_first_q;

  logic [12:0] ghost_q;

  always_ff @(posedge clk) begin
    if (take) begin
      ghost_q <= 13'd0;
    end else if (phase_q && ghost_q < slot_len + 13'd12) begin
      ghost_q <= ghost_q + 1'b1;
    end
  end

  wire running = phase_q && !erased;

  function automatic logic live(input logic [12:0] stage);
    return running && ghost_q >= stage && ghost_q < slot_len + stage;
  endfunction

  function automatic logic [12:0] sample(input logic [12:0] stage);
    return ghost_q - stage;
  endfunction

  function automatic logic at_first(input logic [12:0] stage);
    return live(stage) && ((sample(stage) & (frame_len - 1'b1)) == 0);
  endfunction

  wire [12:0] lane_seen = (ghost_q < 13'd7) ? 13'd0 :
      (ghost_q - 13'd7 < slot_len) ? ghost_q - 13'd7 : slot_len;

  always_comb begin
    if (rst_n) begin
      h_tap_owned: assert (dut.idft_tap_owned_q == (phase_q || tap_at_dft_q));
      h_one_holder: assert (!(phase_q && tap_at_dft_q));
      h_phase: assert (phase_q == (state != ST_IDLE));
      h_room: assert (dut.idft_stat_room_q == (stepped && past_room));
      h_state: assert (state <= 3'd4);
      h_pil: assert (pil_q == (running && ghost_q <= slot_len + 13'd1));
      if (!running) begin
        h_quiet: assert (!dut.idft_rd_busy_q && !idft_pil_rd_en && !dut.idft_rd_data_q &&
            !dut.idft_valid_s1 && !dut.idft_fft_valid_s2 && lane_valid == 3'd0 &&
            !dut.idft_valid_s3 && !dut.idft_keep_s4 && !dut.idft_noise_s4 &&
            !dut.idft_last_s4 && !dut.idft_noise_s5 && !dut.idft_last_s5 &&
            !dut.idft_noise_s6 && !dut.idft_last_s6 && !idft_tap_wr_en &&
            !idft_noise_valid && !dut.idft_rd_last_q && !idft_pil_release);
        h_erased_state: assert (!phase_q || state != ST_RUN);
        h_idle_last: assert (state != ST_IDLE || !idft_noise_last);
      end else begin
        h_range: assert (ncode <= CE_N256 && len != 0 && noise_m <= CE_M_MAX &&
            dut.idft_ncode_q == ncode && dut.idft_len_q == len &&
            dut.idft_last_t_q == CE_IDX_W'(frame_len - 1'b1));
        h_run_state: assert ((state == ST_RUN) == (ghost_q <= slot_len + 13'd10) &&
            state != ST_ERASE);
        h_issue: assert (dut.idft_rd_busy_q == live(13'd0));
        if (live(13'd0)) begin
          h_issue_at: assert ((13'(dut.idft_rd_frame_q) << log_n) + 13'(dut.idft_rd_pos_q) == ghost_q &&
              13'(dut.idft_rd_pos_q) < frame_len);
        end
        h_s1: assert (idft_pil_rd_en == live(13'd1) &&
            dut.idft_rd_last_q == (ghost_q == slot_len));
        h_s2: assert (dut.idft_rd_data_q == live(13'd2) &&
            idft_pil_release == (ghost_q == slot_len + 13'd1));
        h_first_1: assert (!live(13'd1) || dut.idft_rd_first_q == at_first(13'd1));
        h_first_2: assert (!live(13'd2) || dut.idft_rd_data_first_q == at_first(13'd2));
        h_s3: assert (dut.idft_valid_s1 == live(13'd3) &&
            (!live(13'd3) || dut.idft_first_s1 == at_first(13'd3)));
        h_s4: assert (dut.idft_fft_valid_s2 == live(13'd4) &&
            dut.idft_fft_first_s2 == at_first(13'd4));
        h_lane: assert (lane_valid[0] == live(13'd5) && lane_valid[1] == live(13'd6) &&
            lane_valid[2] == live(13'd7) && lane_first[0] == at_first(13'd5) &&
            lane_first[1] == at_first(13'd6) && lane_first[2] == at_first(13'd7));
        if (live(13'd7) && !at_first(13'd7)) begin
          h_lane_index: assert (13'(dut.g_lane[0].u_fft.fft_index_q) ==
              (sample(13'd7) & (frame_len - 1'b1)));
        end
        h_out_frame: assert (13'(dut.idft_out_frame_q) ==
            (((lane_seen + frame_len - 1'b1) >> log_n) & 13'd15));
        h_s8: assert (dut.idft_valid_s3 == live(13'd8));
        if (live(13'd8)) begin
          h_s8_at: assert (13'(dut.idft_index_s3) == (sample(13'd8) & (frame_len - 1'b1)) &&
              13'(dut.idft_frame_s3) == (sample(13'd8) >> log_n));
        end
        h_s9: assert ((live(13'd9) || (!dut.idft_keep_s4 && !dut.idft_noise_s4)) &&
            dut.idft_last_s4 == (ghost_q == slot_len + 13'd8));
        h_s10: assert ((live(13'd10) || (!idft_tap_wr_en && !dut.idft_noise_s5)) &&
            dut.idft_last_s5 == (ghost_q == slot_len + 13'd9));
        h_s11: assert ((live(13'd11) || !dut.idft_noise_s6) &&
            dut.idft_last_s6 == (ghost_q == slot_len + 13'd10));
        h_s12: assert (live(13'd12) || !idft_noise_valid);
      end
    end
  end

`ifdef CE_FV_NOISE
  // Noise helpers: the slot's last-power pulse runs down the noise unit's
  // fixed steps to the push, one slot at a time, and the FIFO had room when
  // the slot was taken
  wire [17:0] noise_steps = {idft_noise_last, noise.noise_last_s1, noise.noise_last_s2,
      noise.noise_last_s3, noise.noise_step_q, noise_stat_push};
  wire noise_one = (noise_steps & (noise_steps - 1'b1)) == 0;

  always_comb begin
    if (rst_n) begin
      h_noise_one: assert (noise_one);
      h_noise_level: assert (stat_level_q <= 3'd4);
      if (!phase_q) begin
        h_noise_idle: assert (noise_steps == 0 && !noise_level_valid);
      end else if (state == ST_RUN || state == ST_ERASE) begin
        h_noise_run: assert (noise_steps == 0 && !noise_level_valid && stat_level_q != 3'd4);
      end else if (noise_level_valid) begin
        h_noise_done: assert (noise_steps[17:1] == 0 &&
            (!noise_steps[0] || stat_level_q != 3'd4));
      end else begin
        h_noise_wait: assert (noise_steps != 0 && !noise_steps[0] && state == 3'd3 &&
            stat_level_q != 3'd4);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_i_stat_no_drop: assert (!noise_stat_push || stat_level_q != 3'd4 || stat_popped);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      a_i_take_free: assert (!take || (!phase_q && !tap_at_dft_q));
      a_i_take_room: assert (!take || (stepped && past_room));
      a_i_tap_write: assert (!idft_tap_wr_en || (phase_q && !tap_at_dft_q));
      a_i_pil_read: assert (!idft_pil_rd_en || pil_q);
      a_i_pil_release: assert (!idft_pil_release || pil_q);
      a_i_offer_owned: assert (!idft_tok_valid || (phase_q && !tap_at_dft_q));
      a_i_noise_after_offer: assert (!idft_tok_valid || (!idft_noise_valid && !idft_tap_wr_en));
    end
  end

  always_ff @(posedge clk) begin
    if (stepped && past_out_offer) begin
      a_i_offer_hold: assert (idft_tok_valid && idft_tok_rec == past_out_rec);
    end
  end

endmodule
