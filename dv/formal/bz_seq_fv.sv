// Formal harness of the sequencer with its scalar unit and RAMs set free
module bz_seq_fv (
    clk,
    rst_n,
    mf_zb_take,
    mf_z_wr_en,
    mf_z_wr_buf,
    mf_z_wr_addr,
    mf_z_wr_data,
    mf_blk_valid,
    mf_blk_ctx,
    mf_blk_zbuf,
    sol_t_valid,
    sol_t_pt,
    sol_t_sum,
    xf_idft_pop,
    xf_xb_wr_en,
    xf_xb_hdl,
    xf_xb_addr,
    xf_xb_wr_data,
    xf_xb_last,
    dm_sb_rd_en,
    dm_sb_rd_hdl,
    dm_sb_rd_bank,
    dm_sb_rd_addr,
    dm_sb_wr_en,
    dm_sb_wr_hdl,
    dm_sb_wr_bank,
    dm_sb_wr_addr,
    dm_sb_wr_data,
    dm_rho_valid,
    dm_rho_hdl,
    dm_rho,
    dm_pass_done,
    dm_pass_hdl,
    dm_pass_final
);
  `include "bz_defs.vh"
  `include "bz_seq_defs.vh"

  localparam integer ADDR_W = BZ_LOG2NMAX;
  localparam integer NSC = BZ_NCTX * BZ_NUSR;
  localparam integer SB_W = BZ_Z_W / 2;
  localparam integer MOD_W = 2 * BZ_NUSR;

  input logic clk;
  input logic rst_n;
  input logic mf_zb_take;
  input logic mf_z_wr_en;
  input logic [1:0] mf_z_wr_buf;
  input logic [ADDR_W-1:0] mf_z_wr_addr;
  input logic [BZ_Z_W-1:0] mf_z_wr_data;
  input logic mf_blk_valid;
  input logic [BZ_BCTX_W-1:0] mf_blk_ctx;
  input logic [1:0] mf_blk_zbuf;
  input logic sol_t_valid;
  input logic [BZ_PT_W-1:0] sol_t_pt;
  input logic [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  input logic xf_idft_pop;
  input logic xf_xb_wr_en;
  input logic [BZ_HDL_W-1:0] xf_xb_hdl;
  input logic [ADDR_W-1:0] xf_xb_addr;
  input logic [BZ_Z_W-1:0] xf_xb_wr_data;
  input logic xf_xb_last;
  input logic dm_sb_rd_en;
  input logic [BZ_HDL_W-1:0] dm_sb_rd_hdl;
  input logic dm_sb_rd_bank;
  input logic [ADDR_W-1:0] dm_sb_rd_addr;
  input logic dm_sb_wr_en;
  input logic [BZ_HDL_W-1:0] dm_sb_wr_hdl;
  input logic dm_sb_wr_bank;
  input logic [ADDR_W-1:0] dm_sb_wr_addr;
  input logic [SB_W-1:0] dm_sb_wr_data;
  input logic dm_rho_valid;
  input logic [BZ_HDL_W-1:0] dm_rho_hdl;
  input logic [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  input logic dm_pass_done;
  input logic [BZ_HDL_W-1:0] dm_pass_hdl;
  input logic dm_pass_final;

  logic seq_zb_free;
  logic [1:0] seq_zb_idx;
  logic seq_blk_ready;
  logic seq_g_rd_en;
  logic [1:0] seq_g_rd_buf;
  logic [ADDR_W-1:0] seq_g_rd_addr;
  logic seq_gbuf_release;
  logic [1:0] seq_gbuf_release_idx;
  logic seq_sol_valid;
  logic [BZ_Z_W-1:0] seq_sol_z;
  logic [BZ_Z_W-1:0] seq_sol_xb;
  logic [BZ_NUSR*BZ_LU_W-1:0] seq_sol_lu;
  logic [BZ_NUSR-1:0] seq_sol_mask;
  logic [BZ_PT_W-1:0] seq_sol_pt;
  logic seq_sol_first;
  logic seq_sol_last;
  logic [BZ_NCTX-1:0] seq_ctx_rdy;
  logic [NSC*BZ_F_W-1:0] seq_ctx_ig;
  logic [NSC*BZ_F_W-1:0] seq_ctx_b;
  logic [BZ_NCTX*MOD_W-1:0] seq_ctx_mod;
  logic [BZ_NCTX*BZ_NUSR-1:0] seq_ctx_mask;
  logic [BZ_NCTX*BZ_TAG_W-1:0] seq_ctx_tag;
  logic [BZ_NCTX*BZ_BLK_W-1:0] seq_ctx_blk;
  logic [SB_W-1:0] seq_sb_rd_data;
  logic seq_rt_done;
  logic seq_st_valid;
  logic [BZ_TAG_W-1:0] seq_st_tag;
  logic [BZ_BLK_W-1:0] seq_st_blk;
  logic [BZ_NUSR*BZ_GAMMA_W-1:0] seq_st_gamma;
  logic [BZ_NUSR*BZ_RHO_W-1:0] seq_st_rho;

  bz_seq dut (.*);

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Views of the sequencer state
  logic [1:0] ctx_zb[0:BZ_NCTX-1];
  logic [SEQ_SB_ID_W-1:0] ctx_sb[0:BZ_NCTX-1];
  logic [SEQ_XB_ID_W-1:0] ctx_slot[0:BZ_NCTX-1];
  logic [1:0] ctx_ncode[0:BZ_NCTX-1];
  logic [BZ_NCTX-1:0] ctx_valid;
  logic [BZ_NZBUF-1:0] zb_free;
  logic [BZ_NXBUF*SEQ_NPART-1:0] slot_busy;
  logic [BZ_NXBUF*2-1:0] slot_ncode;
  logic [BZ_NSBUF*SEQ_NPART-1:0] sb_busy;
  logic [BZ_NSBUF*2-1:0] sb_ncode;
  logic [BZ_HDL_W-1:0] alloc_ptr;
  logic [BZ_HDL_W-1:0] old_ptr;
  logic sel_go;
  logic sel_pass1;
  logic sel_final;
  logic [BZ_HDL_W-1:0] sel_hdl;
  logic [1:0] sel_ncode;
  logic [SEQ_XB_ID_W-1:0] slot_pick;
  logic [SEQ_SB_ID_W-1:0] sb_pick;
  logic rel;
  logic rel_erase;
  logic [BZ_HDL_W-1:0] rel_hdl;
  logic fin_done;
  logic iss_go;
  logic [SEQ_CREDIT_W-1:0] credit;

  always_comb begin
    for (int h = 0; h < BZ_NCTX; h++) begin
      ctx_zb[h] = dut.seq_ctx_zb_q[h];
      ctx_sb[h] = dut.seq_ctx_sb_q[h];
      ctx_slot[h] = dut.seq_ctx_slot_q[h];
      ctx_ncode[h] = dut.seq_ctx_q[h][BZ_C_DESC_LSB+BZ_D_NCODE_LSB+:2];
    end
  end

  assign ctx_valid = dut.seq_ctx_valid_q;
  assign zb_free = dut.seq_zb_free_q;
  assign slot_busy = dut.seq_slot_busy;
  assign slot_ncode = dut.seq_slot_ncode;
  assign sb_busy = dut.seq_sb_busy;
  assign sb_ncode = dut.seq_sb_ncode;
  assign alloc_ptr = dut.seq_alloc_ptr_q;
  assign old_ptr = dut.seq_old_ptr_q;
  assign sel_go = dut.seq_sel_go;
  assign sel_pass1 = dut.seq_sel_pass1;
  assign sel_final = dut.seq_sel_final;
  assign sel_hdl = dut.seq_sel_hdl;
  assign sel_ncode = dut.seq_sel_ncode;
  assign slot_pick = dut.seq_slot_pick;
  assign sb_pick = dut.seq_sb_pick;
  assign rel = dut.seq_rel;
  assign rel_erase = dut.seq_rd_pt_s1[BZ_PT_ERASE_BIT];
  assign rel_hdl = dut.seq_rel_hdl;
  assign fin_done = dm_pass_done && dm_pass_final;
  assign iss_go = dut.seq_iss_go;
  assign credit = dut.seq_credit_q;

  wire blk_erase = mf_blk_ctx[BZ_C_ERASE_BIT];
  wire [1:0] blk_ncode = mf_blk_ctx[BZ_C_DESC_LSB+BZ_D_NCODE_LSB+:2];
  wire [BZ_D_PASS_W-1:0] blk_passes = mf_blk_ctx[BZ_C_DESC_LSB+BZ_D_PASS_LSB+:BZ_D_PASS_W];

  // Ownership as the neighbours see it
  logic [BZ_NZBUF-1:0] mf_own;
  logic [BZ_NCTX-1:0] zb_own;
  logic [BZ_NCTX-1:0] slot_own;
  logic [BZ_NCTX-1:0] sb_own;
  logic [BZ_NCTX-1:0] reads_done;
  logic [BZ_NCTX-1:0] fin_issued;
  logic [2:0] issued[0:BZ_NCTX-1];
  logic [2:0] npass_of[0:BZ_NCTX-1];
  logic [2:0] blk_no[0:BZ_NCTX-1];
  logic [2:0] alloc_count;
  logic [2:0] final_count;
  logic [7:0] outstanding;

  // The offered z buffer, one cycle back
  logic offer_q;
  logic [1:0] offer_idx_q;

  always_ff @(posedge clk) begin
    offer_q <= rst_n && seq_zb_free && !mf_zb_take;
    offer_idx_q <= seq_zb_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mf_own <= '0;
      zb_own <= '0;
      slot_own <= '0;
      sb_own <= '0;
      reads_done <= '0;
      fin_issued <= '0;
      alloc_count <= '0;
      final_count <= '0;
      outstanding <= '0;
      for (int h = 0; h < BZ_NCTX; h++) begin
        blk_no[h] <= '0;
        issued[h] <= '0;
        npass_of[h] <= '0;
      end
    end else begin
      if (mf_zb_take) mf_own[seq_zb_idx] <= 1'b1;
      if (mf_blk_valid) begin
        if (!blk_erase) begin
          mf_own[mf_blk_zbuf] <= 1'b0;
          zb_own[alloc_ptr] <= 1'b1;
        end
        reads_done[alloc_ptr] <= 1'b0;
        fin_issued[alloc_ptr] <= 1'b0;
        issued[alloc_ptr] <= '0;
        npass_of[alloc_ptr] <= (blk_erase || blk_passes == 0) ? 3'd1 : 3'(blk_passes);
        blk_no[alloc_ptr] <= alloc_count;
        alloc_count <= alloc_count + 1'b1;
      end
      if (sel_go && sel_pass1) begin
        slot_own[sel_hdl] <= 1'b1;
        sb_own[sel_hdl] <= 1'b1;
      end
      if (sel_go) issued[sel_hdl] <= issued[sel_hdl] + 1'b1;
      if (sel_go && sel_final) begin
        final_count <= final_count + 1'b1;
        fin_issued[sel_hdl] <= 1'b1;
      end
      if (rel) begin
        slot_own[rel_hdl] <= 1'b0;
        if (!rel_erase) zb_own[rel_hdl] <= 1'b0;
        reads_done[rel_hdl] <= 1'b1;
      end
      if (fin_done) sb_own[dm_pass_hdl] <= 1'b0;
      outstanding <= outstanding + iss_go - xf_idft_pop;
    end
  end

  logic [2:0] nvalid;

  always_comb begin
    nvalid = '0;
    for (int h = 0; h < BZ_NCTX; h++) nvalid = nvalid + ctx_valid[h];
  end

  // Legal neighbours. The MF claims a free z buffer, fills it and hands it over
  // with a complete block. The demapper finishes a block only after its final
  // pass has read its last subcarrier, and finishes blocks in the order their
  // final passes were issued. It never reads and writes one sbar bank in the
  // same cycle. The IDFT pops only issued work.
  always_comb begin
    if (rst_n) begin
      assume (!mf_zb_take || seq_zb_free);
      assume (!mf_blk_valid || seq_blk_ready);
      assume (!mf_blk_valid || blk_erase ||
          (mf_own[mf_blk_zbuf] && !(mf_zb_take && seq_zb_idx == mf_blk_zbuf)));
      assume (!mf_blk_valid || (blk_ncode <= BZ_N256 && blk_passes != 0 && blk_passes <= BZ_NPASS_MAX));
      assume (!dm_pass_done || ctx_valid[dm_pass_hdl]);
      assume (!fin_done || (reads_done[dm_pass_hdl] && blk_no[dm_pass_hdl] == alloc_count - nvalid));
      assume (!xf_idft_pop || outstanding != 0);
      assume (!(dm_sb_rd_en && dm_sb_wr_en) || dm_sb_rd_bank != dm_sb_wr_bank);
    end
  end

  function automatic integer nparts(input logic [1:0] ncode);
    nparts = (ncode == BZ_N64) ? 4 : (ncode == BZ_N128) ? 2 : 1;
  endfunction

  // Derived views for the helper invariants
  logic [BZ_NCTX-1:0] ctx_erase;
  logic [BZ_HDL_W-1:0] age_of[0:BZ_NCTX-1];
  logic [2:0] base_no;
  logic [2:0] nfin;
  logic [BZ_NZBUF-1:0] zb_held;
  logic [BZ_NXBUF*SEQ_NPART-1:0] slot_held;
  logic [BZ_NSBUF*SEQ_NPART-1:0] sb_held;
  logic switch_wait;
  wire [BZ_HDL_W-1:0] iss_hdl = dut.seq_iss_hdl_q;
  wire [BZ_HDL_W-1:0] s1_hdl = dut.seq_rd_pt_s1[BZ_PT_HDL_LSB+:BZ_HDL_W];

  always_comb begin
    nfin = '0;
    zb_held = '0;
    slot_held = '0;
    sb_held = '0;
    for (int h = 0; h < BZ_NCTX; h++) begin
      ctx_erase[h] = dut.seq_ctx_q[h][BZ_C_ERASE_BIT];
      age_of[h] = h[BZ_HDL_W-1:0] - old_ptr;
      nfin = nfin + (ctx_valid[h] && fin_issued[h]);
      if (zb_own[h]) zb_held[ctx_zb[h]] = 1'b1;
      if (slot_own[h]) slot_held[ctx_slot[h]] = 1'b1;
      if (sb_own[h] && ctx_sb[h][SEQ_SB_ID_W-1:SEQ_PART_W] < BZ_NSBUF) sb_held[ctx_sb[h]] = 1'b1;
    end
    base_no = alloc_count - nvalid;
    switch_wait = 1'b0;
    for (int h = 0; h < BZ_NCTX; h++) begin
      if (ctx_valid[h] && issued[h] + 3'd1 < npass_of[h] && age_of[h] < age_of[sel_hdl] &&
          ctx_ncode[h] > ctx_ncode[sel_hdl]) begin
        switch_wait = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Buffers are taken from the free pools only
      if (mf_zb_take) a_zb_take_free: assert (zb_free[seq_zb_idx]);
      if (offer_q) a_zb_offer_hold: assert (seq_zb_free && seq_zb_idx == offer_idx_q);
      if (sel_go && sel_pass1) begin
        a_slot_pick_free: assert (!slot_busy[slot_pick] && slot_pick[1:0] < nparts(sel_ncode) &&
            (slot_busy[slot_pick[2]*4+:4] == '0 || slot_ncode[slot_pick[2]*2+:2] == sel_ncode));
        a_sb_pick_free: assert (sb_pick[3:2] < BZ_NSBUF && !sb_busy[sb_pick] &&
            sb_pick[1:0] < nparts(sel_ncode) &&
            (sb_busy[sb_pick[3:2]*4+:4] == '0 || sb_ncode[sb_pick[3:2]*2+:2] == sel_ncode));
      end

      // One access per one-port sbar bank
      if (dm_sb_rd_en && dm_sb_wr_en) begin
        a_sb_port: assert ({dut.seq_sb_rd_id[3:2], dm_sb_rd_bank} !=
                           {dut.seq_sb_wr_id[3:2], dm_sb_wr_bank});
      end

      // An owned buffer is never free and never shared
      for (int b = 0; b < BZ_NZBUF; b++) begin
        if (mf_own[b]) assert (!zb_free[b]);
      end
      for (int h = 0; h < BZ_NCTX; h++) begin
        if (zb_own[h]) begin
          assert (!zb_free[ctx_zb[h]] && !mf_own[ctx_zb[h]]);
          assert (ctx_valid[h]);
        end
        if (slot_own[h]) begin
          assert (slot_busy[ctx_slot[h]] && slot_ncode[ctx_slot[h][2]*2+:2] == ctx_ncode[h]);
          assert (ctx_slot[h][1:0] < nparts(ctx_ncode[h]));
          assert (ctx_valid[h]);
        end
        if (sb_own[h]) begin
          assert (ctx_sb[h][3:2] < BZ_NSBUF && sb_busy[ctx_sb[h]]);
          assert (sb_ncode[ctx_sb[h][3:2]*2+:2] == ctx_ncode[h]);
          assert (ctx_sb[h][1:0] < nparts(ctx_ncode[h]));
          assert (ctx_valid[h]);
        end
        for (int k = 0; k < BZ_NCTX; k++) begin
          if (h != k) begin
            if (zb_own[h] && zb_own[k]) assert (ctx_zb[h] != ctx_zb[k]);
            if (slot_own[h] && slot_own[k] && ctx_slot[h][2] == ctx_slot[k][2]) begin
              assert (ctx_slot[h][1:0] != ctx_slot[k][1:0] && ctx_ncode[h] == ctx_ncode[k]);
            end
            if (sb_own[h] && sb_own[k] && ctx_sb[h][3:2] == ctx_sb[k][3:2]) begin
              assert (ctx_sb[h][1:0] != ctx_sb[k][1:0] && ctx_ncode[h] == ctx_ncode[k]);
            end
          end
        end
      end

      // Live contexts are the ones from the oldest up to the allocation pointer
      assert (nvalid[BZ_HDL_W-1:0] == alloc_ptr - old_ptr);
      for (int h = 0; h < BZ_NCTX; h++) begin
        assert (ctx_valid[h] == ({1'b0, age_of[h]} < nvalid));
      end

      // Final passes start in block order, and no pass of a smaller N starts while
      // an older block of a larger N has a pass to come before its final one
      if (sel_go && sel_final) a_final_order: assert (blk_no[sel_hdl] == final_count);
      if (sel_go) a_switch_wait: assert (!switch_wait);

      // Helpers for induction. They tie the shadow ownership to the pass
      // counters and the issue pipeline, and are proved with the rest.
      a_alloc_ptr: assert (alloc_count[BZ_HDL_W-1:0] == alloc_ptr);
      a_fin_ptr: assert (dut.seq_fin_ptr_q == final_count[BZ_HDL_W-1:0]);
      a_fin_count: assert (final_count - base_no == nfin);
      a_fin_prefix: assert (nfin <= nvalid);
      for (int h = 0; h < BZ_NCTX; h++) begin
        if (ctx_valid[h]) begin
          assert (blk_no[h] == base_no + 3'(age_of[h]));
          assert (fin_issued[h] == ({1'b0, age_of[h]} < nfin));
          assert (dut.seq_ctx_pass_q[h] <= dut.seq_ctx_npass[h]);
          assert (fin_issued[h] == (dut.seq_ctx_pass_q[h] == dut.seq_ctx_npass[h]));
          assert (issued[h] == dut.seq_ctx_pass_q[h] && npass_of[h] == dut.seq_ctx_npass[h]);
          assert (ctx_ncode[h] <= BZ_N256);
          assert (!reads_done[h] || fin_issued[h]);
          assert (slot_own[h] == (dut.seq_ctx_pass_q[h] != 0 && !reads_done[h]));
          assert (sb_own[h] == (dut.seq_ctx_pass_q[h] != 0));
          assert (zb_own[h] == (!ctx_erase[h] && !reads_done[h]));
          assert (dut.seq_ctx_npass[h] != 0 && dut.seq_ctx_npass[h] <= BZ_NPASS_MAX);
        end else begin
          assert (!zb_own[h] && !slot_own[h] && !sb_own[h]);
        end
      end
      for (int b = 0; b < BZ_NZBUF; b++) begin
        assert (zb_free[b] == !(mf_own[b] || zb_held[b]));
      end
      for (int b = 0; b < BZ_NXBUF * SEQ_NPART; b++) begin
        assert (slot_busy[b] == slot_held[b]);
      end
      for (int b = 0; b < BZ_NSBUF * SEQ_NPART; b++) begin
        assert (sb_busy[b] == sb_held[b]);
      end

      // The pass being issued and the read in stage 1 belong to live blocks
      if (dut.seq_iss_active_q) begin
        assert (ctx_valid[iss_hdl] && dut.seq_ctx_pass_q[iss_hdl] != 0 && !reads_done[iss_hdl]);
        assert (dut.seq_iss_slot_q == ctx_slot[iss_hdl] && dut.seq_iss_zb_q == ctx_zb[iss_hdl]);
        assert (dut.seq_iss_erase_q == ctx_erase[iss_hdl]);
        assert (dut.seq_iss_final_q == fin_issued[iss_hdl]);
      end
      if (dut.seq_rd_valid_s1) begin
        assert (ctx_valid[s1_hdl] && dut.seq_ctx_pass_q[s1_hdl] != 0 && !reads_done[s1_hdl]);
        assert (dut.seq_rd_slot_s1 == ctx_slot[s1_hdl] && dut.seq_rd_zb_s1 == ctx_zb[s1_hdl]);
        assert (rel_erase == ctx_erase[s1_hdl]);
        assert (!dut.seq_rd_pt_s1[BZ_PT_FINAL_BIT] || fin_issued[s1_hdl]);
        if (dut.seq_iss_active_q && dut.seq_rd_pt_s1[BZ_PT_FINAL_BIT]) begin
          assert (!dut.seq_rd_last_s1 || iss_hdl != s1_hdl);
        end
        if (dut.seq_iss_active_q && !dut.seq_rd_last_s1) begin
          assert (iss_hdl == s1_hdl && dut.seq_rd_pt_s1[BZ_PT_FINAL_BIT] == dut.seq_iss_final_q);
        end
      end

      // IDFT credit
      a_credit_max: assert (credit <= BZ_IDFT_FIFO_DEPTH);
      a_credit_count: assert ({1'b0, credit} == outstanding);
    end
  end

endmodule
