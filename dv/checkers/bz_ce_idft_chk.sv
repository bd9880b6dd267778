// Assertions on the estimator's IDFT phase: tokens, memory ownership, lanes
module bz_ce_idft_chk (
    clk,
    rst_n,
    in_tok_valid,
    in_tok_rec,
    idft_tok_ready,
    ctrl_stat_room,
    idft_pil_rd_en,
    idft_pil_rd_addr,
    idft_pil_release,
    idft_tap_wr_en,
    idft_tap_wr_addr,
    dft_tap_release,
    idft_noise_start,
    idft_noise_rec,
    idft_noise_valid,
    idft_noise_last,
    noise_level_valid,
    idft_tok_valid,
    idft_tok_rec,
    dft_tok_ready,
    fft_ncode,
    lane_in_valid,
    lane_in_first,
    lane_out_valid,
    lane_out_first,
    lane_out_index
);

  `include "bz_ce_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic in_tok_valid;
  input logic [CE_REC_W-1:0] in_tok_rec;
  input logic idft_tok_ready;
  input logic ctrl_stat_room;
  input logic idft_pil_rd_en;
  input logic [CE_PIL_ADDR_W-1:0] idft_pil_rd_addr;
  input logic idft_pil_release;
  input logic idft_tap_wr_en;
  input logic [CE_TAP_ADDR_W-1:0] idft_tap_wr_addr;
  input logic dft_tap_release;
  input logic idft_noise_start;
  input logic [CE_REC_W-1:0] idft_noise_rec;
  input logic idft_noise_valid;
  input logic idft_noise_last;
  input logic noise_level_valid;
  input logic idft_tok_valid;
  input logic [CE_REC_W-1:0] idft_tok_rec;
  input logic dft_tok_ready;
  input logic [1:0] fft_ncode;
  input logic lane_in_valid;
  input logic lane_in_first;
  input logic [CE_NLANE-1:0] lane_out_valid;
  input logic [CE_NLANE-1:0] lane_out_first;
  input logic [CE_NLANE*CE_IDX_W-1:0] lane_out_index;

  logic take;
  logic hand;
  logic [1:0] slot_ncode;
  logic [CE_L_W-1:0] slot_len;
  logic slot_erased;
  logic [8:0] frame_points;
  logic [12:0] slot_reads;

  assign take = in_tok_valid && idft_tok_ready;
  assign hand = idft_tok_valid && dft_tok_ready;
  assign slot_ncode = idft_tok_rec[CE_REC_NCODE_LSB+:2];
  assign slot_len = idft_tok_rec[CE_REC_L_LSB+:CE_L_W];
  assign slot_erased = idft_tok_rec[CE_REC_ERASED_BIT];
  assign frame_points = 9'd64 << slot_ncode;
  assign slot_reads = 13'(frame_points) << 4;

  // Ownership as seen at the ports
  logic in_phase;
  logic tap_at_dft;
  logic pil_owned;
  logic noise_open;
  logic [12:0] read_count;
  logic [4:0] lane_frames;
  logic [CE_IDX_W:0] lane_in_pos;
  logic lane_last_out;
  logic [CE_REC_W-1:0] taken_rec;

  always_ff @(posedge clk) begin
    if (take) taken_rec <= in_tok_rec;
  end

  assign lane_last_out = lane_out_valid[0] &&
      (9'(lane_out_index[CE_IDX_W-1:0]) == frame_points - 9'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_phase <= 1'b0;
      tap_at_dft <= 1'b0;
      pil_owned <= 1'b0;
      noise_open <= 1'b0;
      read_count <= '0;
      lane_frames <= '0;
      lane_in_pos <= '0;
    end else begin
      if (take) in_phase <= 1'b1;
      else if (hand) in_phase <= 1'b0;
      if (hand) tap_at_dft <= 1'b1;
      else if (dft_tap_release) tap_at_dft <= 1'b0;
      if (take && !in_tok_rec[CE_REC_ERASED_BIT]) pil_owned <= 1'b1;
      else if (idft_pil_release) pil_owned <= 1'b0;
      if (idft_noise_start) noise_open <= 1'b1;
      else if (idft_noise_last) noise_open <= 1'b0;
      if (take) read_count <= '0;
      else if (idft_pil_rd_en) read_count <= read_count + 13'd1;
      lane_frames <= lane_frames + 5'(lane_in_valid && lane_in_first) - 5'(lane_last_out);
      if (lane_in_valid) begin
        lane_in_pos <= (9'(lane_in_pos) + 9'd1 == frame_points) ? '0 : lane_in_pos + 1'b1;
      end
    end
  end

  // Tokens
  a_in_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tok_valid && !idft_tok_ready |=> in_tok_valid && $stable(in_tok_rec));

  a_out_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tok_valid && !dft_tok_ready |=> idft_tok_valid && $stable(idft_tok_rec));

  a_offer_with_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tok_valid |-> noise_level_valid && in_phase);

  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> $past(ctrl_stat_room));

  a_token_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({idft_tok_ready, idft_tok_valid, idft_pil_rd_en, idft_pil_release, idft_tap_wr_en,
                   idft_noise_start, idft_noise_valid, idft_noise_last}));

  // Tap RAM: one slot at a time, from the IDFT start to the DFT's release
  a_tap_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !in_phase && !tap_at_dft);

  a_tap_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dft_tap_release |-> tap_at_dft);

  a_tap_write_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tap_wr_en |-> in_phase && !slot_erased && !tap_at_dft);

  a_tap_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tap_wr_en |-> idft_tap_wr_addr < 12'(CE_TAP_DEPTH) &&
          (idft_tap_wr_addr % 12'(CE_L_MAX)) < 12'(slot_len));

  // Pilot RAMs: reads only while owned, exactly 16N of them before the release
  a_pil_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) idft_pil_rd_en |-> pil_owned && !take);

  a_pil_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_pil_rd_en |-> 12'(idft_pil_rd_addr) < 12'(frame_points) << 3);

  a_pil_release_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_pil_release |-> pil_owned && read_count == slot_reads && !idft_pil_rd_en);

  // Noise path stays inside its slot
  a_noise_start_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> idft_noise_start);

  a_noise_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) idft_noise_start |-> !noise_open);

  a_noise_rec :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_noise_start |-> idft_noise_rec == taken_rec);

  a_rec_kept :
  assert property (@(posedge clk) disable iff (!rst_n) in_phase |-> idft_tok_rec == taken_rec);

  a_noise_valid_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_noise_valid |-> noise_open && !slot_erased);

  a_noise_last_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) idft_noise_last |-> noise_open);

  a_noise_before_offer :
  assert property (@(posedge clk) disable iff (!rst_n) idft_tok_valid |-> !noise_open);

  // Lanes: in step, whole frames without gaps, N fixed while a frame is inside
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_out_valid == {CE_NLANE{lane_out_valid[0]}} &&
          (!lane_out_valid[0] || (lane_out_first == {CE_NLANE{lane_out_first[0]}} &&
          lane_out_index == {CE_NLANE{lane_out_index[CE_IDX_W-1:0]}})));

  a_lane_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lane_in_first |-> lane_in_valid);

  a_lane_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_in_valid |-> lane_in_first == (lane_in_pos == '0));

  a_lane_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) lane_in_pos != '0 |-> lane_in_valid);

  a_ncode_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lane_frames != '0 |-> $stable(fft_ncode));

  a_ncode_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lane_in_valid |-> fft_ncode == slot_ncode);

  a_lane_frames :
  assert property (@(posedge clk) disable iff (!rst_n) lane_frames <= 5'd16);

endmodule

bind bz_ce_idft bz_ce_idft_chk u_bz_ce_idft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_tok_valid(in_tok_valid),
    .in_tok_rec(in_tok_rec),
    .idft_tok_ready(idft_tok_ready),
    .ctrl_stat_room(ctrl_stat_room),
    .idft_pil_rd_en(idft_pil_rd_en),
    .idft_pil_rd_addr(idft_pil_rd_addr),
    .idft_pil_release(idft_pil_release),
    .idft_tap_wr_en(idft_tap_wr_en),
    .idft_tap_wr_addr(idft_tap_wr_addr),
    .dft_tap_release(dft_tap_release),
    .idft_noise_start(idft_noise_start),
    .idft_noise_rec(idft_noise_rec),
    .idft_noise_valid(idft_noise_valid),
    .idft_noise_last(idft_noise_last),
    .noise_level_valid(noise_level_valid),
    .idft_tok_valid(idft_tok_valid),
    .idft_tok_rec(idft_tok_rec),
    .dft_tok_ready(dft_tok_ready),
    .fft_ncode(idft_ncode_q),
    .lane_in_valid(idft_fft_valid_s2),
    .lane_in_first(idft_fft_first_s2),
    .lane_out_valid(idft_lane_valid),
    .lane_out_first(idft_lane_first),
    .lane_out_index(idft_lane_index)
);
