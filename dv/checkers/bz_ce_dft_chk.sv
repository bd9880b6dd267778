// Assertions on the DFT phase's tokens, memory ownership, lane framing and writes
module bz_ce_dft_chk (
    clk,
    rst_n,
    idft_tok_valid,
    idft_tok_rec,
    dft_tok_ready,
    idft_tap_wr_en,
    tap_rd_en,
    dft_tap_release,
    dft_out_wr_en,
    dft_out_wr_addr,
    out_ram_release,
    dft_sat_inc,
    dft_tok_valid,
    dft_tok_rec,
    out_tok_ready,
    lane_in_valid,
    lane_in_first,
    lane_ncode
);

  `include "bz_ce_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic idft_tok_valid;
  input logic [CE_REC_W-1:0] idft_tok_rec;
  input logic dft_tok_ready;
  input logic idft_tap_wr_en;
  input logic tap_rd_en;
  input logic dft_tap_release;
  input logic dft_out_wr_en;
  input logic [CE_OUT_ADDR_W-1:0] dft_out_wr_addr;
  input logic out_ram_release;
  input logic [CE_NUSR*CE_SAT_INC_W-1:0] dft_sat_inc;
  input logic dft_tok_valid;
  input logic [CE_REC_W-1:0] dft_tok_rec;
  input logic out_tok_ready;
  input logic lane_in_valid;
  input logic lane_in_first;
  input logic [1:0] lane_ncode;

  logic take;
  logic hand;
  logic tap_owned_q;
  logic slot_q;
  logic oram_q;
  logic [CE_OUT_ADDR_W:0] wr_count_q;
  logic [CE_IDX_W:0] lane_pos_q;
  logic [CE_OUT_ADDR_W:0] slot_beats;
  logic [CE_IDX_W:0] lane_n;
  logic slot_erased;
  logic [2:0] wr_user;
  logic [CE_SAT_INC_W-1:0] wr_sat;
  logic sat_elsewhere;

  assign take = idft_tok_valid && dft_tok_ready;
  assign hand = dft_tok_valid && out_tok_ready;
  assign slot_erased = dft_tok_rec[CE_REC_ERASED_BIT];
  assign slot_beats = (CE_OUT_ADDR_W + 1)'(64 * 64) << dft_tok_rec[CE_REC_NCODE_LSB+:2];
  assign lane_n = (CE_IDX_W + 1)'(64) << lane_ncode;
  assign wr_user = dft_out_wr_addr[2:0];
  assign wr_sat = dft_sat_inc[wr_user*CE_SAT_INC_W+:CE_SAT_INC_W];

  always_comb begin
    sat_elsewhere = 1'b0;
    for (int user = 0; user < CE_NUSR; user++) begin
      if (user != int'(wr_user) && dft_sat_inc[user*CE_SAT_INC_W+:CE_SAT_INC_W] != '0) begin
        sat_elsewhere = 1'b1;
      end
    end
  end

  // Ownership: tap RAM from take to release, the slot from take to hand-over,
  // the output RAM from take until the output unit releases it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_owned_q <= 1'b0;
      slot_q <= 1'b0;
      oram_q <= 1'b0;
      wr_count_q <= '0;
      lane_pos_q <= '0;
    end else begin
      if (take) begin
        tap_owned_q <= 1'b1;
      end else if (dft_tap_release) begin
        tap_owned_q <= 1'b0;
      end
      if (take) begin
        slot_q <= 1'b1;
      end else if (hand) begin
        slot_q <= 1'b0;
      end
      if (take) begin
        oram_q <= 1'b1;
      end else if (out_ram_release) begin
        oram_q <= 1'b0;
      end
      if (take) begin
        wr_count_q <= '0;
      end else if (dft_out_wr_en) begin
        wr_count_q <= wr_count_q + 1'b1;
      end
      if (lane_in_valid) begin
        lane_pos_q <= (lane_pos_q == lane_n - 1'b1) ? '0 : lane_pos_q + 1'b1;
      end
    end
  end

  // Tokens
  a_in_tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tok_valid && !dft_tok_ready |=> idft_tok_valid && $stable(
      idft_tok_rec
  ));

  a_out_tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dft_tok_valid && !out_tok_ready |=> dft_tok_valid && $stable(
      dft_tok_rec
  ));

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !oram_q && !slot_q && !tap_owned_q);

  a_offer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dft_tok_valid |-> slot_q);

  a_hand_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand |-> (!tap_owned_q || dft_tap_release) && wr_count_q == (slot_erased ? '0 : slot_beats));

  // Tap RAM
  a_tap_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(idft_tap_wr_en && tap_rd_en));

  a_tap_write_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) idft_tap_wr_en |-> !tap_owned_q);

  a_tap_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tap_rd_en |-> tap_owned_q);

  a_tap_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dft_tap_release |-> tap_owned_q);

  a_tap_erased_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && idft_tok_rec[CE_REC_ERASED_BIT] |=> dft_tap_release);

  // Output RAM writes and saturation counts
  a_oram_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      dft_out_wr_en |-> slot_q && !slot_erased && !dft_tok_valid);

  a_oram_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dft_out_wr_en |-> {1'b0, dft_out_wr_addr} < slot_beats);

  a_oram_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) out_ram_release |-> oram_q && !slot_q);

  a_sat_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) dft_sat_inc != '0 |-> dft_out_wr_en);

  a_sat_write_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      dft_out_wr_en |-> !sat_elsewhere && wr_sat <= CE_SAT_INC_W'(CE_NLANE));

  a_sat_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      dft_out_wr_en && !dft_tok_rec[CE_REC_MASK_LSB+int'(wr_user)] |-> wr_sat == '0);

  // Lane framing: N samples per frame, no gap inside a frame
  a_lane_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_in_valid |-> lane_in_first == (lane_pos_q == '0));

  a_lane_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_in_valid |-> lane_pos_q == '0);

endmodule

bind bz_ce_dft bz_ce_dft_chk u_bz_ce_dft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .idft_tok_valid(idft_tok_valid),
    .idft_tok_rec(idft_tok_rec),
    .dft_tok_ready(dft_tok_ready),
    .idft_tap_wr_en(idft_tap_wr_en),
    .tap_rd_en(dft_rd_en_s1),
    .dft_tap_release(dft_tap_release),
    .dft_out_wr_en(dft_out_wr_en),
    .dft_out_wr_addr(dft_out_wr_addr),
    .out_ram_release(out_ram_release),
    .dft_sat_inc(dft_sat_inc),
    .dft_tok_valid(dft_tok_valid),
    .dft_tok_rec(dft_tok_rec),
    .out_tok_ready(out_tok_ready),
    .lane_in_valid(dft_valid_q[6]),
    .lane_in_first(dft_first_q[6]),
    .lane_ncode(dft_ncode)
);
