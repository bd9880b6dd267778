// Simulation copies of the formal properties in dv/formal

// Descriptor queue
module bz_formal_queue_chk (
    input logic clk,
    input logic rst_n,
    input logic ctrl_push_req,
    input logic [57:0] ctrl_push_desc,
    input logic ctrl_push_reject,
    input logic ctrl_full,
    input logic chan_ld_done,
    input logic mf_in_done,
    input logic seq_rt_done,
    input logic ctrl_retire_ack,
    input logic ctrl_ld_valid,
    input logic [61:0] ctrl_ld_desc,
    input logic ctrl_in_valid,
    input logic [61:0] ctrl_in_desc,
    input logic [3:0] ctrl_tail_q,
    input logic [3:0] ctrl_loader_q,
    input logic [3:0] ctrl_ingress_q,
    input logic [3:0] ctrl_retire_q
);

  // Cursors move by one, and only on their own event
  a_q_tail_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ctrl_push_req && !ctrl_push_reject) |=> ctrl_tail_q == $past(ctrl_tail_q));

  a_q_full_reject :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_push_req && ctrl_full |-> ctrl_push_reject);

  a_q_loader_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ctrl_loader_q == $past(ctrl_loader_q) ||
      ($past(chan_ld_done) && ctrl_loader_q == $past(ctrl_loader_q) + 1'b1));

  a_q_ingress_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ctrl_ingress_q == $past(ctrl_ingress_q) ||
      ($past(mf_in_done) && ctrl_ingress_q == $past(ctrl_ingress_q) + 1'b1));

  a_q_retire_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ctrl_retire_q == $past(ctrl_retire_q) ||
      ($past(seq_rt_done) && ctrl_retire_q == $past(ctrl_retire_q) + 1'b1));

  a_q_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ld_valid == (ctrl_loader_q != ctrl_tail_q) && ctrl_in_valid == (ctrl_ingress_q != ctrl_loader_q));

  a_q_retire_guard :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_retire_ack |-> ctrl_retire_q != ctrl_ingress_q);

  // One accepted push in a few is followed through the queue
  logic track_live;
  logic [3:0] track_tag;
  logic [57:0] track_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_live <= 1'b0;
      track_tag  <= '0;
      track_desc <= '0;
    end else if (!track_live && ctrl_push_req && !ctrl_push_reject && $urandom_range(3) == 0) begin
      track_live <= 1'b1;
      track_tag  <= ctrl_tail_q;
      track_desc <= ctrl_push_desc;
    end else if (track_live && ctrl_retire_ack && ctrl_retire_q == track_tag) begin
      track_live <= 1'b0;
    end
  end

  a_q_track_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_live |-> 4'(track_tag - ctrl_retire_q) < 4'(ctrl_tail_q - ctrl_retire_q));

  a_q_track_ld :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_live && ctrl_ld_valid && ctrl_loader_q == track_tag |-> ctrl_ld_desc[57:0] == track_desc);

  a_q_track_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_live && ctrl_in_valid && ctrl_ingress_q == track_tag |-> ctrl_in_desc[57:0] == track_desc);

endmodule

// Flop FIFO
module bz_formal_fifo_chk #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 4,
    parameter int ADDR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_in_valid,
    input logic fifo_in_ready,
    input logic [WIDTH-1:0] fifo_in_data,
    input logic fifo_out_valid,
    input logic fifo_out_ready,
    input logic [WIDTH-1:0] fifo_out_data,
    input logic [ADDR_W:0] fifo_level,
    input logic [ADDR_W-1:0] wr_ptr_q,
    input logic [ADDR_W-1:0] rd_ptr_q
);

  wire push = fifo_in_valid && fifo_in_ready;
  wire pop = fifo_out_valid && fifo_out_ready;

  a_f_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(fifo_level) <= DEPTH && fifo_in_ready == (int'(fifo_level) != DEPTH) &&
      fifo_out_valid == (fifo_level != 0));

  a_f_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(wr_ptr_q) < DEPTH && int'(rd_ptr_q) < DEPTH &&
      (int'(wr_ptr_q) + DEPTH - int'(rd_ptr_q)) % DEPTH == int'(fifo_level) % DEPTH);

  a_f_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> int'(fifo_level) == int'($past(fifo_level)) + int'($past(push)) - int'($past(pop)));

  a_f_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_out_valid && !fifo_out_ready |=> fifo_out_valid && $stable(fifo_out_data));

  // One pushed word in a few, and the words ahead of it
  logic track_live;
  logic [WIDTH-1:0] track_data;
  int track_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_live  <= 1'b0;
      track_data  <= '0;
      track_ahead <= 0;
    end else if (!track_live) begin
      if (push && $urandom_range(3) == 0) begin
        track_live  <= 1'b1;
        track_data  <= fifo_in_data;
        track_ahead <= int'(fifo_level) - int'(pop);
      end
    end else if (pop) begin
      if (track_ahead == 0) track_live <= 1'b0;
      else track_ahead <= track_ahead - 1;
    end
  end

  a_f_track_inside :
  assert property (@(posedge clk) disable iff (!rst_n) track_live |-> track_ahead < int'(fifo_level));

  a_f_track_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_live && pop && track_ahead == 0 |-> fifo_out_data == track_data);

endmodule

// Sequencer ownership, block order and IDFT credit. The first group checks
// that the neighbours keep the rules the formal proof assumes of them.
module bz_formal_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic mf_zb_take,
    input logic seq_zb_free,
    input logic [1:0] seq_zb_idx,
    input logic mf_blk_valid,
    input logic seq_blk_ready,
    input logic [70:0] mf_blk_ctx,
    input logic [1:0] mf_blk_zbuf,
    input logic dm_pass_done,
    input logic dm_pass_final,
    input logic [1:0] dm_pass_hdl,
    input logic dm_sb_rd_en,
    input logic dm_sb_rd_bank,
    input logic dm_sb_wr_en,
    input logic dm_sb_wr_bank,
    input logic xf_idft_pop,
    input logic [3:0] seq_ctx_valid_q,
    input logic [70:0] seq_ctx_q[4],
    input logic [1:0] seq_ctx_zb_q[4],
    input logic [3:0] seq_ctx_sb_q[4],
    input logic [2:0] seq_ctx_slot_q[4],
    input logic [3:0] seq_zb_free_q,
    input logic [7:0] seq_slot_busy,
    input logic [3:0] seq_slot_ncode,
    input logic [11:0] seq_sb_busy,
    input logic [5:0] seq_sb_ncode,
    input logic [3:0] seq_sb_rd_id,
    input logic [3:0] seq_sb_wr_id,
    input logic [1:0] seq_alloc_ptr_q,
    input logic [1:0] seq_old_ptr_q,
    input logic seq_sel_go,
    input logic seq_sel_pass1,
    input logic seq_sel_final,
    input logic [1:0] seq_sel_hdl,
    input logic [1:0] seq_sel_ncode,
    input logic [2:0] seq_slot_pick,
    input logic [3:0] seq_sb_pick,
    input logic seq_rel,
    input logic [1:0] seq_rel_hdl,
    input logic [6:0] seq_rd_pt_s1,
    input logic seq_iss_go,
    input logic [6:0] seq_credit_q
);

  `include "bz_defs.vh"

  wire fin_done = dm_pass_done && dm_pass_final;
  wire blk_erase = mf_blk_ctx[BZ_C_ERASE_BIT];
  wire [1:0] blk_ncode = mf_blk_ctx[BZ_C_DESC_LSB+BZ_D_NCODE_LSB+:2];
  wire [BZ_D_PASS_W-1:0] blk_passes = mf_blk_ctx[BZ_C_DESC_LSB+BZ_D_PASS_LSB+:BZ_D_PASS_W];

  function automatic int nparts(logic [1:0] ncode);
    return ncode == BZ_N64 ? 4 : ncode == BZ_N128 ? 2 : 1;
  endfunction

  // Ownership as the neighbours see it
  logic [3:0] mf_own;
  logic [3:0] zb_own;
  logic [3:0] slot_own;
  logic [3:0] sb_own;
  logic [3:0] reads_done;
  logic [2:0] blk_no[4];
  logic [2:0] issued[4];
  logic [2:0] npass_of[4];
  logic [2:0] alloc_count;
  logic [2:0] final_count;
  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_own <= '0;
      zb_own <= '0;
      slot_own <= '0;
      sb_own <= '0;
      reads_done <= '0;
      alloc_count <= '0;
      final_count <= '0;
      outstanding <= 0;
      for (int h = 0; h < 4; h++) blk_no[h] <= '0;
    end else begin
      if (mf_zb_take) mf_own[seq_zb_idx] <= 1'b1;
      if (mf_blk_valid) begin
        if (!blk_erase) begin
          mf_own[mf_blk_zbuf] <= 1'b0;
          zb_own[seq_alloc_ptr_q] <= 1'b1;
        end
        reads_done[seq_alloc_ptr_q] <= 1'b0;
        issued[seq_alloc_ptr_q] <= '0;
        npass_of[seq_alloc_ptr_q] <= (blk_erase || blk_passes == 0) ? 3'd1 : 3'(blk_passes);
        blk_no[seq_alloc_ptr_q] <= alloc_count;
        alloc_count <= alloc_count + 1'b1;
      end
      if (seq_sel_go && seq_sel_pass1) begin
        slot_own[seq_sel_hdl] <= 1'b1;
        sb_own[seq_sel_hdl] <= 1'b1;
      end
      if (seq_sel_go) issued[seq_sel_hdl] <= issued[seq_sel_hdl] + 1'b1;
      if (seq_sel_go && seq_sel_final) final_count <= final_count + 1'b1;
      if (seq_rel) begin
        slot_own[seq_rel_hdl] <= 1'b0;
        if (!seq_rd_pt_s1[BZ_PT_ERASE_BIT]) zb_own[seq_rel_hdl] <= 1'b0;
        reads_done[seq_rel_hdl] <= 1'b1;
      end
      if (fin_done) sb_own[dm_pass_hdl] <= 1'b0;
      outstanding <= outstanding + int'(seq_iss_go) - int'(xf_idft_pop);
    end
  end

  logic [2:0] nvalid;
  logic [2:0] age_of[4];
  logic [1:0] ctx_ncode[4];
  logic switch_wait;

  always_comb begin
    nvalid = '0;
    switch_wait = 1'b0;
    for (int h = 0; h < 4; h++) begin
      nvalid = nvalid + 3'(seq_ctx_valid_q[h]);
      age_of[h] = {1'b0, 2'(h - seq_old_ptr_q)};
      ctx_ncode[h] = seq_ctx_q[h][BZ_C_DESC_LSB+BZ_D_NCODE_LSB+:2];
    end
    for (int h = 0; h < 4; h++) begin
      if (seq_ctx_valid_q[h] && age_of[h] < age_of[seq_sel_hdl] && issued[h] + 3'd1 < npass_of[h] &&
          ctx_ncode[h] > ctx_ncode[seq_sel_hdl])
        switch_wait = 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Rules of the neighbours
  a_s_env_take : assert property (mf_zb_take |-> seq_zb_free);
  a_s_env_blk : assert property (mf_blk_valid |-> seq_blk_ready);
  a_s_env_zbuf :
  assert property (mf_blk_valid && !blk_erase |-> mf_own[mf_blk_zbuf] &&
                   !(mf_zb_take && seq_zb_idx == mf_blk_zbuf));
  a_s_env_desc :
  assert property (mf_blk_valid |->
                   blk_ncode <= BZ_N256 && blk_passes != 0 && int'(blk_passes) <= BZ_NPASS_MAX);
  a_s_env_done : assert property (dm_pass_done |-> seq_ctx_valid_q[dm_pass_hdl]);
  a_s_env_final :
  assert property (fin_done |-> reads_done[dm_pass_hdl] && blk_no[dm_pass_hdl] == alloc_count - nvalid);
  a_s_env_pop : assert property (xf_idft_pop |-> outstanding != 0);
  a_s_env_bank : assert property (dm_sb_rd_en && dm_sb_wr_en |-> dm_sb_rd_bank != dm_sb_wr_bank);

  // Pools
  a_s_take_free : assert property (mf_zb_take |-> seq_zb_free_q[seq_zb_idx]);
  a_s_offer_hold :
  assert property (seq_zb_free && !mf_zb_take |=> seq_zb_free && $stable(seq_zb_idx));
  a_s_pick_free :
  assert property (seq_sel_go && seq_sel_pass1 |->
                   !seq_slot_busy[4*seq_slot_pick[2]+seq_slot_pick[1:0]] &&
                   int'(seq_slot_pick[1:0]) < nparts(seq_sel_ncode) &&
                   (seq_slot_busy[4*seq_slot_pick[2]+:4] == '0 ||
                    seq_slot_ncode[2*seq_slot_pick[2]+:2] == seq_sel_ncode) &&
                   seq_sb_pick[3:2] < 2'd3 && !seq_sb_busy[4*seq_sb_pick[3:2]+seq_sb_pick[1:0]] &&
                   int'(seq_sb_pick[1:0]) < nparts(seq_sel_ncode) &&
                   (seq_sb_busy[4*seq_sb_pick[3:2]+:4] == '0 ||
                    seq_sb_ncode[2*seq_sb_pick[3:2]+:2] == seq_sel_ncode));

  genvar h, k;
  generate
    for (h = 0; h < 4; h++) begin : g_own
      a_s_mf_busy : assert property (mf_own[h] |-> !seq_zb_free_q[h]);
      a_s_zb_busy :
      assert property (zb_own[h] |-> seq_ctx_valid_q[h] && !seq_zb_free_q[seq_ctx_zb_q[h]] &&
                       !mf_own[seq_ctx_zb_q[h]]);
      a_s_slot_busy :
      assert property (slot_own[h] |-> seq_ctx_valid_q[h] &&
                       seq_slot_busy[4*seq_ctx_slot_q[h][2]+seq_ctx_slot_q[h][1:0]] &&
                       seq_slot_ncode[2*seq_ctx_slot_q[h][2]+:2] == ctx_ncode[h] &&
                       int'(seq_ctx_slot_q[h][1:0]) < nparts(ctx_ncode[h]));
      a_s_sb_busy :
      assert property (sb_own[h] |-> seq_ctx_valid_q[h] && seq_ctx_sb_q[h][3:2] < 2'd3 &&
                       seq_sb_busy[4*seq_ctx_sb_q[h][3:2]+seq_ctx_sb_q[h][1:0]] &&
                       seq_sb_ncode[2*seq_ctx_sb_q[h][3:2]+:2] == ctx_ncode[h] &&
                       int'(seq_ctx_sb_q[h][1:0]) < nparts(ctx_ncode[h]));
      a_s_ctx_ring : assert property (seq_ctx_valid_q[h] == (age_of[h] < nvalid));
      for (k = h + 1; k < 4; k++) begin : g_pair
        a_s_zb_pair : assert property (zb_own[h] && zb_own[k] |-> seq_ctx_zb_q[h] != seq_ctx_zb_q[k]);
        a_s_slot_pair :
        assert property (slot_own[h] && slot_own[k] && seq_ctx_slot_q[h][2] == seq_ctx_slot_q[k][2] |->
                         seq_ctx_slot_q[h][1:0] != seq_ctx_slot_q[k][1:0] &&
                         ctx_ncode[h] == ctx_ncode[k]);
        a_s_sb_pair :
        assert property (sb_own[h] && sb_own[k] && seq_ctx_sb_q[h][3:2] == seq_ctx_sb_q[k][3:2] |->
                         seq_ctx_sb_q[h][1:0] != seq_ctx_sb_q[k][1:0] &&
                         ctx_ncode[h] == ctx_ncode[k]);
      end
    end
  endgenerate

  // One access per one-port sbar bank
  a_s_sb_port :
  assert property (dm_sb_rd_en && dm_sb_wr_en |->
                   {seq_sb_rd_id[3:2], dm_sb_rd_bank} != {seq_sb_wr_id[3:2], dm_sb_wr_bank});

  // Block order, N switches and credit
  a_s_ctx_count : assert property (nvalid[1:0] == 2'(seq_alloc_ptr_q - seq_old_ptr_q));
  a_s_final_order : assert property (seq_sel_go && seq_sel_final |-> blk_no[seq_sel_hdl] == final_count);
  a_s_switch : assert property (seq_sel_go |-> !switch_wait);
  a_s_credit :
  assert property (int'(seq_credit_q) <= BZ_IDFT_FIFO_DEPTH && int'(seq_credit_q) == outstanding);

endmodule

// Demapper LLR FIFO. The first check is the reservation rule the formal proof
// assumes of the demapper.
module bz_formal_demap_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] ff_in_valid,
    input logic [76:0] ff_in_beat0,
    input logic [76:0] ff_in_beat1,
    input logic m_llr_tvalid,
    input logic m_llr_tready,
    input logic [63:0] m_llr_tdata,
    input logic [2:0] m_llr_tid,
    input logic [8:0] m_llr_tuser,
    input logic m_llr_tlast,
    input logic [1:0] ff_stage_cnt_q,
    input logic ff_word_valid_q,
    input logic [9:0] ff_words_q,
    input logic ff_rd_pend_q,
    input logic [1:0] ff_out_valid_q,
    input logic [1:0] ff_out_beat_q,
    input logic ff_out_rd_q,
    input logic ff_out_wr_q,
    input logic [8:0] ff_wr_ptr_q,
    input logic [8:0] ff_rd_ptr_q
);

  `include "bz_defs.vh"
  `include "bz_demap.vh"

  wire [76:0] out_beat = {m_llr_tlast, m_llr_tuser, m_llr_tid, m_llr_tdata};
  wire pop = m_llr_tvalid && m_llr_tready;
  wire [1:0] in_count = 2'(ff_in_valid[0]) + 2'(ff_in_valid[1]);
  wire [1:0] out_words = 2'(ff_out_valid_q[0]) + 2'(ff_out_valid_q[1]);

  int held;
  int ptr_dist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 0;
    else held <= held + int'(in_count) - int'(pop);
  end

  assign ptr_dist = (int'(ff_wr_ptr_q) + DM_FIFO_WORDS - int'(ff_rd_ptr_q)) % DM_FIFO_WORDS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_d_env_room : assert property (held + int'(in_count) <= DM_FIFO_CAP);

  a_d_held :
  assert property (held == int'(ff_stage_cnt_q) + 4 * (int'(ff_word_valid_q) + int'(ff_words_q) +
                   int'(ff_rd_pend_q) + int'(out_words)) - int'(ff_out_beat_q));
  a_d_out_ring :
  assert property (out_words == 2'd1 ? ff_out_valid_q[ff_out_rd_q] && ff_out_wr_q != ff_out_rd_q
                                     : ff_out_wr_q == ff_out_rd_q);
  a_d_valid : assert property (m_llr_tvalid == (out_words != 2'd0));
  a_d_ptr :
  assert property (int'(ff_wr_ptr_q) < DM_FIFO_WORDS && int'(ff_rd_ptr_q) < DM_FIFO_WORDS &&
                   ptr_dist == int'(ff_words_q) % DM_FIFO_WORDS);

  // One input beat in a few, and the beats ahead of it
  logic track_live;
  logic [76:0] track_beat;
  int track_ahead;
  logic track_lane;

  always_comb track_lane = ($urandom_range(1) == 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_live  <= 1'b0;
      track_beat  <= '0;
      track_ahead <= 0;
    end else if (!track_live) begin
      if (ff_in_valid[track_lane] && $urandom_range(7) == 0) begin
        track_live  <= 1'b1;
        track_beat  <= track_lane ? ff_in_beat1 : ff_in_beat0;
        track_ahead <= held - int'(pop) + int'(track_lane && ff_in_valid[0]);
      end
    end else if (pop) begin
      if (track_ahead == 0) track_live <= 1'b0;
      else track_ahead <= track_ahead - 1;
    end
  end

  a_d_track_inside : assert property (track_live |-> track_ahead < held);
  a_d_track_beat : assert property (track_live && pop && track_ahead == 0 |-> out_beat == track_beat);

endmodule

bind bz_ctrl_queue bz_formal_queue_chk u_formal_queue_chk (.*);

bind bz_fifo bz_formal_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_formal_fifo_chk (
    .*
);

bind bz_seq bz_formal_seq_chk u_formal_seq_chk (.*);

bind bz_demap_fifo bz_formal_demap_fifo_chk u_formal_demap_fifo_chk (.*);
