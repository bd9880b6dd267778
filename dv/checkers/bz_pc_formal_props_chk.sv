// Simulation copies of the precoder's loader and antennas unit proofs in
// dv/formal, with the neighbour rules those proofs assume as assertions

// Plane pairs, slot tokens and H plane banks of the loader
module bz_pc_formal_load_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] ld_prep_q,
    input logic [1:0] ld_use_q,
    input logic [1:0] ld_pair_set,
    input logic [1:0] ld_use_clr,
    input logic ld_slot_end,
    input logic [3:0] ld_desc_tag,
    input logic ld_tok_push,
    input logic [17:0] ld_tok,
    input logic ld_c_valid,
    input logic inv_c_ready,
    input logic [17:0] ld_c_tok,
    input logic [1:0] pow_prep_done,
    input logic [1:0] ant_use_done,
    input logic ld_row_done,
    input logic ld_cur_pair,
    input logic pow_h_req,
    input logic pow_h_pair,
    input logic ld_h_gnt,
    input logic [1:0] hram_pow_rd,
    input logic ant_h_req,
    input logic ant_h_pair,
    input logic ld_in_data,
    input logic ld_slot_pair_q,
    input logic [3:0] ld_slot_tag_q
);

  `include "bz_pc_defs.vh"

  wire c_xfer = ld_c_valid && inv_c_ready;
  wire [PC_TAG_W-1:0] c_tag = ld_c_tok[PC_TOK_TAG_LSB+:PC_TAG_W];
  wire c_pair = ld_c_tok[PC_TOK_PAIR_BIT];
  wire c_first = ld_c_tok[PC_TOK_FIRST_BIT];
  wire c_last = ld_c_tok[PC_TOK_LAST_BIT];
  wire c_abort = ld_c_tok[PC_TOK_ABORT_BIT];
  wire c_skip = c_abort && c_first;
  wire c_close = c_last || (c_abort && !c_first);
  wire push_skip = ld_tok[PC_TOK_ABORT_BIT] && ld_tok[PC_TOK_FIRST_BIT];
  wire use_pulse = ant_use_done != '0;

  // Each pair as its neighbours see it: owning slot, the parts still held and
  // whether the inverse has the closing token; tokens of the pair queued here
  logic [1:0] g_prep;
  logic [1:0] g_use;
  logic [1:0] g_closed;
  logic [PC_TAG_W-1:0] g_tag[2];
  logic [4:0] g_seq[2];
  logic [4:0] end_cnt;
  logic [4:0] use_cnt;
  logic [2:0] work[2];
  logic [1:0] use_match;
  logic tok_seen_q;
  logic tok_closed_q;
  logic [PC_TAG_W-1:0] tok_tag_q;

  always_comb begin
    for (int p = 0; p < 2; p++) use_match[p] = g_use[p] && g_seq[p] == use_cnt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_prep <= '0;
      g_use <= '0;
      g_closed <= '0;
      end_cnt <= '0;
      use_cnt <= '0;
      tok_seen_q <= 1'b0;
      tok_closed_q <= 1'b0;
      tok_tag_q <= '0;
      for (int p = 0; p < 2; p++) begin
        work[p] <= '0;
        g_tag[p] <= '0;
        g_seq[p] <= '0;
      end
    end else begin
      end_cnt <= end_cnt + ld_slot_end;
      use_cnt <= use_cnt + use_pulse;
      for (int p = 0; p < 2; p++) begin
        if (ld_pair_set[p]) begin
          g_prep[p] <= 1'b1;
          g_use[p] <= 1'b1;
          g_closed[p] <= 1'b0;
          g_tag[p] <= ld_desc_tag;
          g_seq[p] <= end_cnt;
        end else begin
          if (pow_prep_done[p]) g_prep[p] <= 1'b0;
          if (use_pulse && use_match[p]) g_use[p] <= 1'b0;
          if (c_xfer && !c_skip && c_close && c_pair == p) g_closed[p] <= 1'b1;
        end
        work[p] <= work[p] + 3'(ld_tok_push && !push_skip && ld_tok[PC_TOK_PAIR_BIT] == p) -
            3'(c_xfer && !c_skip && c_pair == p);
      end
      if (c_xfer) begin
        tok_seen_q <= 1'b1;
        tok_closed_q <= c_close || c_skip;
        tok_tag_q <= c_tag;
      end
    end
  end

  // Neighbour rules the proof assumes
  a_p_prep_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(pow_prep_done) && (pow_prep_done & ~(g_prep & g_closed)) == '0);

  a_p_use_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_pulse |-> $onehot0(ant_use_done) && end_cnt != use_cnt &&
      (use_match == '0 || ant_use_done == use_match));

  a_b_pow_rule :
  assert property (@(posedge clk) disable iff (!rst_n) pow_h_req |-> ld_prep_q[pow_h_pair]);

  a_b_ant_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_h_req |-> ld_use_q[ant_h_pair] && !ld_prep_q[ant_h_pair]);

  // Pairs
  a_p_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ld_pair_set));

  a_p_skip_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_pulse && use_match == '0 |-> ld_use_clr == '0);

  for (genvar gp = 0; gp < 2; gp++) begin : g_pair
    a_p_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        ld_pair_set[gp] |-> !ld_prep_q[gp] && !ld_use_q[gp]);

    a_p_prep_ghost :
    assert property (@(posedge clk) disable iff (!rst_n) ld_prep_q[gp] == g_prep[gp]);

    a_p_use_ghost :
    assert property (@(posedge clk) disable iff (!rst_n) ld_use_q[gp] == g_use[gp]);

    a_p_tok_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        ld_c_valid && !c_skip && c_pair == gp |->
        g_prep[gp] && !g_closed[gp] && g_tag[gp] == c_tag);

    a_p_prep_idle :
    assert property (@(posedge clk) disable iff (!rst_n) pow_prep_done[gp] |-> work[gp] == '0);

    // H plane banks: one access per cycle, the loader writing an owned pair,
    // and the power unit reading with its request and the grant, never in a
    // cycle with a row write
    a_b_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0({ld_row_done && ld_cur_pair == gp, ant_h_req && ant_h_pair == gp,
                  hram_pow_rd[gp]}));

    a_b_pow_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        hram_pow_rd[gp] |-> pow_h_req && ld_h_gnt && pow_h_pair == gp);

    a_b_pow_wr :
    assert property (@(posedge clk) disable iff (!rst_n) hram_pow_rd[gp] |-> !ld_row_done);

    a_b_wr_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        ld_row_done && ld_cur_pair == gp |-> ld_prep_q[gp] && ld_use_q[gp]);
  end

  // Tokens
  a_p_tok_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && tok_seen_q |->
      (tok_closed_q ? c_tag == tok_tag_q + 1'b1 : c_tag == tok_tag_q));

  a_p_skip_tok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && c_skip |->
      !c_last && ld_c_tok[PC_TOK_K_LSB+:8] == 8'd0 && (!tok_seen_q || tok_closed_q));

  a_p_abort_tok :
  assert property (@(posedge clk) disable iff (!rst_n) ld_c_valid && c_abort |-> !c_last);

  a_p_first_tok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !c_abort && c_first |-> ld_c_tok[PC_TOK_K_LSB+:8] == 8'd0);

  // The slot being loaded owns both parts of its pair, not yet closed
  a_p_loading_use :
  assert property (@(posedge clk) disable iff (!rst_n) ld_in_data |-> g_use[ld_slot_pair_q]);

  a_p_loading_prep :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_in_data |-> g_prep[ld_slot_pair_q] && !g_closed[ld_slot_pair_q] &&
      g_tag[ld_slot_pair_q] == ld_slot_tag_q);

endmodule

// Output packets and release markers of the antennas unit
module bz_pc_formal_ant_chk (
    input logic clk,
    input logic rst_n,
    input logic sym_u_valid,
    input logic ant_u_ready,
    input logic sym_u_release,
    input logic [7:0] sym_u_k,
    input logic [1:0] sym_u_ncode,
    input logic [3:0] sym_u_tag,
    input logic [3:0] sym_u_block,
    input logic sym_u_pair,
    input logic m_ant_tvalid,
    input logic m_ant_tready,
    input logic [8:0] m_ant_tuser,
    input logic m_ant_tlast,
    input logic [1:0] ant_use_done,
    input logic ant_marker_done,
    input logic ant_rec_valid_q,
    input logic ant_rec_rel_q,
    input logic [2:0] ant_g_q,
    input logic [9:0] ant_bv_q,
    input logic [4:0] ant_out_level,
    input logic ant_out_ready
);

  `include "bz_pc_defs.vh"

  wire take = sym_u_valid && ant_u_ready;
  wire take_data = take && !sym_u_release;
  wire take_marker = take && sym_u_release;
  wire pop = m_ant_tvalid && m_ant_tready;

  function automatic logic [7:0] k_last(input logic [1:0] ncode);
    return (ncode == PC_N64) ? 8'd63 : (ncode == PC_N128) ? 8'd127 : 8'd255;
  endfunction

  // Record order, beats owed, headers of blocks still owed, and the marker
  // being held
  logic [7:0] k_next;
  logic [3:0] blk_tag;
  logic [3:0] blk_idx;
  logic [1:0] blk_ncode;
  logic [11:0] owed;
  logic [10:0] out_beat;
  logic [3:0] hdr_tag[2];
  logic [3:0] hdr_blk[2];
  logic [1:0] hdr_ncode[2];
  logic hdr_wr;
  logic hdr_rd;
  logic mark_live;
  logic mark_pair;
  logic [11:0] mark_owed;
  logic mark_done_q;
  logic done_pair_q;
  wire [10:0] beat_last = {k_last(hdr_ncode[hdr_rd]), 3'd7};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_next <= '0;
      owed <= '0;
      out_beat <= '0;
      hdr_wr <= 1'b0;
      hdr_rd <= 1'b0;
      mark_live <= 1'b0;
      mark_done_q <= 1'b0;
    end else begin
      if (take_data) begin
        k_next <= (sym_u_k == k_last(sym_u_ncode)) ? 8'd0 : sym_u_k + 1'b1;
      end
      owed <= owed + (take_data ? 12'd8 : 12'd0) - 12'(pop);
      if (pop) begin
        out_beat <= (out_beat == beat_last) ? 11'd0 : out_beat + 1'b1;
      end
      if (take_data && sym_u_k == 8'd0) begin
        hdr_wr <= !hdr_wr;
        hdr_tag[hdr_wr] <= sym_u_tag;
        hdr_blk[hdr_wr] <= sym_u_block;
        hdr_ncode[hdr_wr] <= sym_u_ncode;
        blk_tag <= sym_u_tag;
        blk_idx <= sym_u_block;
        blk_ncode <= sym_u_ncode;
      end
      if (pop && out_beat == beat_last) begin
        hdr_rd <= !hdr_rd;
      end
      mark_done_q <= ant_marker_done;
      done_pair_q <= mark_pair;
      if (take_marker) begin
        mark_live <= 1'b1;
        mark_pair <= sym_u_pair;
        mark_owed <= owed - 12'(pop);
      end else if (mark_live) begin
        if (ant_marker_done) mark_live <= 1'b0;
        mark_owed <= mark_owed - 12'(pop);
      end
    end
  end

  // Symbols unit rules the proof assumes
  a_o_rec_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_u_valid && !sym_u_release |-> sym_u_k == k_next);

  a_o_rec_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_u_valid && !sym_u_release && k_next != 8'd0 |->
      sym_u_tag == blk_tag && sym_u_block == blk_idx && sym_u_ncode == blk_ncode);

  a_o_rec_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_u_valid && sym_u_release |-> k_next == 8'd0);

  a_o_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_u_valid && !ant_u_ready |=> sym_u_valid &&
      $stable({sym_u_k, sym_u_tag, sym_u_block, sym_u_pair, sym_u_release, sym_u_ncode}));

  // Beats owed are held inside, and nothing is pushed into a full FIFO
  a_o_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed == ((ant_rec_valid_q && !ant_rec_rel_q) ? 12'd8 - 12'(ant_g_q) : 12'd0) +
      12'($countones(ant_bv_q)) + 12'(ant_out_level));

  a_o_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ant_bv_q[9] |-> ant_out_ready);

  a_o_pop_owed :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> owed != '0);

  // One packet a block of 8N beats, TLAST on its last beat only, the block's
  // tag and index on every beat
  a_o_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ant_tvalid |-> m_ant_tlast == (out_beat == beat_last));

  a_o_tuser :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ant_tvalid |-> m_ant_tuser[PC_TAG_W+:PC_TAG_W] == hdr_tag[hdr_rd] &&
      m_ant_tuser[0+:PC_BLK_W] == hdr_blk[hdr_rd]);

  // Markers wait for every earlier beat and release their own pair once
  a_o_marker_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_marker_done |-> mark_live && mark_owed == '0);

  a_o_use_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_use_done != '0 |-> mark_done_q && ant_use_done == (done_pair_q ? 2'b10 : 2'b01));

endmodule

bind bz_pc_load bz_pc_formal_load_chk u_formal_load_chk (
    .*,
    .hram_pow_rd({u_hram.g_plane[1].plane_pow, u_hram.g_plane[0].plane_pow})
);

bind bz_pc_ant bz_pc_formal_ant_chk u_formal_ant_chk (.*);
