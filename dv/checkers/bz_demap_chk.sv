// Assertions on the demapper's LLR stream, FIFO, sbar port, rho and pass events
module bz_demap_chk (
    clk,
    rst_n,
    xf_i_valid,
    xf_i_first,
    xf_i_hdl,
    dm_i_ready,
    seq_ctx_rdy,
    dm_sb_rd_en,
    dm_sb_rd_bank,
    dm_sb_wr_en,
    dm_sb_wr_bank,
    dm_d_valid,
    dm_d_pt,
    dm_rho_valid,
    dm_rho_hdl,
    dm_rho,
    dm_pass_done,
    dm_pass_hdl,
    dm_pass_final,
    dm_ev_sat,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tdata,
    m_llr_tid,
    m_llr_tuser,
    m_llr_tlast,
    rsv,
    fire_s12,
    final_s12,
    act_s12,
    emit,
    mod_s12,
    ncode_s12,
    c_s12,
    n_s12,
    beat_valid,
    beat0,
    beat1,
    wb_word,
    wb_pend,
    final_done,
    ff_words,
    ff_word_valid,
    ff_complete,
    ff_rd_go,
    ff_rd_pend,
    ff_out_valid,
    ff_out_wr,
    rho_start,
    rho_busy
);
  `include "bz_defs.vh"
  `include "bz_demap.vh"

  input logic clk;
  input logic rst_n;
  input logic xf_i_valid;
  input logic xf_i_first;
  input logic [BZ_HDL_W-1:0] xf_i_hdl;
  input logic dm_i_ready;
  input logic [BZ_NCTX-1:0] seq_ctx_rdy;
  input logic dm_sb_rd_en;
  input logic dm_sb_rd_bank;
  input logic dm_sb_wr_en;
  input logic dm_sb_wr_bank;
  input logic dm_d_valid;
  input logic [BZ_PT_W-1:0] dm_d_pt;
  input logic dm_rho_valid;
  input logic [BZ_HDL_W-1:0] dm_rho_hdl;
  input logic [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  input logic dm_pass_done;
  input logic [BZ_HDL_W-1:0] dm_pass_hdl;
  input logic dm_pass_final;
  input logic [BZ_NUSR*BZ_SATCNT_W-1:0] dm_ev_sat;
  input logic m_llr_tvalid;
  input logic m_llr_tready;
  input logic [BZ_LLR_DATA_W-1:0] m_llr_tdata;
  input logic [BZ_LLR_TID_W-1:0] m_llr_tid;
  input logic [BZ_LLR_TUSER_W-1:0] m_llr_tuser;
  input logic m_llr_tlast;
  input logic [DM_RSV_W-1:0] rsv;
  input logic fire_s12;
  input logic final_s12;
  input logic [1:0] act_s12;
  input logic [1:0] emit;
  input logic [3:0] mod_s12;
  input logic [1:0] ncode_s12;
  input logic [1:0] c_s12;
  input logic [BZ_LOG2NMAX-1:0] n_s12;
  input logic [1:0] beat_valid;
  input logic [DM_BEAT_W-1:0] beat0;
  input logic [DM_BEAT_W-1:0] beat1;
  input logic wb_word;
  input logic [1:0] wb_pend;
  input logic final_done;
  input logic [DM_FIFO_ADDR_W:0] ff_words;
  input logic ff_word_valid;
  input logic ff_complete;
  input logic ff_rd_go;
  input logic ff_rd_pend;
  input logic [1:0] ff_out_valid;
  input logic ff_out_wr;
  input logic rho_start;
  input logic rho_busy;

  localparam int RSV_LIMIT = DM_FIFO_CAP - 2;

  wire  pop = m_llr_tvalid && m_llr_tready;

  // Reset. A simulation that starts with rst_n already low sees no reset edge,
  // so the flops only clear at the first clock edge and the check starts after it.
  logic clk_seen = 1'b0;
  always @(posedge clk) clk_seen <= 1'b1;

  a_llr_valid_reset :
  assert property (@(posedge clk) clk_seen && !rst_n |-> !m_llr_tvalid);

  // AXI4-Stream master holds a beat until it is taken
  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(
      m_llr_tdata
  ) && $stable(
      m_llr_tid
  ) && $stable(
      m_llr_tuser
  ) && $stable(
      m_llr_tlast
  ));

  // A first sample taken before the scalars of its handle are ready makes
  // the frame wait from the next cycle until they are
  logic waiting;
  logic [BZ_HDL_W-1:0] wait_hdl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else if (waiting) begin
      waiting <= !seq_ctx_rdy[wait_hdl];
    end else if (xf_i_valid && dm_i_ready && xf_i_first && !seq_ctx_rdy[xf_i_hdl]) begin
      waiting  <= 1'b1;
      wait_hdl <= xf_i_hdl;
    end
  end

  // dm_i_ready drops only for FIFO room or a frame waiting for its scalars
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !dm_i_ready |-> (int'(rsv) > RSV_LIMIT) || waiting);
  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) (int'(rsv) <= RSV_LIMIT) && !waiting |-> dm_i_ready);

  // FIFO bounds
  a_rsv_cap :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rsv) <= DM_FIFO_CAP);
  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ff_word_valid |-> int'(ff_words) < DM_FIFO_WORDS);
  a_ram_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ff_rd_go |-> ff_words != 0);
  a_stage_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) ff_complete |-> !ff_word_valid);
  a_out_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) ff_rd_pend |-> !ff_out_valid[ff_out_wr]);

  // Beats held in the FIFO never exceed the reservation
  int beats_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_held <= 0;
    else beats_held <= beats_held + int'(beat_valid[0]) + int'(beat_valid[1]) - int'(pop);
  end
  a_held_in_rsv :
  assert property (@(posedge clk) disable iff (!rst_n) beats_held >= 0 && beats_held <= int'(rsv));

  // sbar port: one access per bank per cycle, write-back never overrun
  a_sb_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dm_sb_rd_en && dm_sb_wr_en && dm_sb_rd_bank == dm_sb_wr_bank));
  a_sb_wb_free :
  assert property (@(posedge clk) disable iff (!rst_n) wb_word |-> wb_pend == 2'b00);

  // DFT gets nothing of a final pass
  a_dft_nonfinal :
  assert property (@(posedge clk) disable iff (!rst_n) dm_d_valid |-> !dm_d_pt[BZ_PT_FINAL_BIT]);

  // rho within [0, 0.99], followed by the pass's done
  a_rho_then_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    dm_rho_valid |=> dm_pass_done && !dm_pass_final && dm_pass_hdl == $past(
      dm_rho_hdl
  ));
  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(final_done && dm_rho_valid));
  a_rho_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rho_start |-> !rho_busy);

  // Per user: rho within [0, 0.99], 0 to 8 saturation events
  for (genvar gu = 0; gu < BZ_NUSR; gu++) begin : g_user
    a_rho_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      dm_rho_valid |-> int'(dm_rho[BZ_RHO_W*gu+:BZ_RHO_W]) <= BZ_RHO_MAX);
    a_sat_range :
    assert property (@(posedge clk) disable iff (!rst_n) dm_ev_sat[4*gu+:4] <= 4'd8);
  end

  // One TLAST per user-block: the packer closes exactly N * 2 mb / 8 beats
  // per user with the last symbol, and at the port a user's TUSER changes only
  // after its TLAST
  int user_beats[BZ_NUSR];
  int block_beats[BZ_NUSR];
  int fifo_beats[BZ_NUSR];
  logic [BZ_NUSR-1:0] open_block;
  logic [BZ_LLR_TUSER_W-1:0] open_tuser[BZ_NUSR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < BZ_NUSR; u++) user_beats[u] <= 0;
    end else if (fire_s12 && final_s12) begin
      for (int l = 0; l < 2; l++) begin
        automatic int u = 2 * int'(c_s12) + l;
        automatic int mb = int'(mod_s12[2*l+:2]) + 1;
        automatic int nsym = 64 << ncode_s12;
        automatic int base = (int'(n_s12) == 0) ? 0 : user_beats[u];
        if (act_s12[l]) begin
          user_beats[u] <= base + int'(emit[l]);
          if (int'(n_s12) == 0) block_beats[u] <= nsym * 2 * mb / 8;
          if (int'(n_s12) == nsym - 1) begin
            a_last_beat :
            assert (emit[l] && base + 1 == nsym * 2 * mb / 8)
            else $error("user %0d closed its block after %0d beats", u, base + 1);
          end
        end
      end
    end
  end

  // Beats into the FIFO carry TLAST exactly on the user-block's last one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < BZ_NUSR; u++) fifo_beats[u] <= 0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        automatic logic [DM_BEAT_W-1:0] beat = (l == 0) ? beat0 : beat1;
        automatic int u = int'(beat[BZ_LLR_DATA_W+:BZ_LLR_TID_W]);
        automatic bit last = beat[DM_BEAT_W-1];
        if (beat_valid[l]) begin
          a_tlast_place :
          assert (last == (fifo_beats[u] + 1 == block_beats[u]))
          else
            $error(
                "user %0d beat %0d of %0d has TLAST %0d", u, fifo_beats[u] + 1, block_beats[u], last
            );
          fifo_beats[u] <= last ? 0 : fifo_beats[u] + 1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_block <= '0;
    end else if (pop) begin
      if (open_block[m_llr_tid]) begin
        a_tuser_const :
        assert (m_llr_tuser == open_tuser[m_llr_tid])
        else $error("user %0d changed TUSER inside a user-block", m_llr_tid);
      end
      open_block[m_llr_tid] <= !m_llr_tlast;
      open_tuser[m_llr_tid] <= m_llr_tuser;
    end
  end

endmodule

bind bz_demap bz_demap_chk u_bz_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xf_i_valid(xf_i_valid),
    .xf_i_first(xf_i_first),
    .xf_i_hdl(xf_i_pt[BZ_PT_HDL_LSB+:BZ_HDL_W]),
    .dm_i_ready(dm_i_ready),
    .seq_ctx_rdy(seq_ctx_rdy),
    .dm_sb_rd_en(dm_sb_rd_en),
    .dm_sb_rd_bank(dm_sb_rd_bank),
    .dm_sb_wr_en(dm_sb_wr_en),
    .dm_sb_wr_bank(dm_sb_wr_bank),
    .dm_d_valid(dm_d_valid),
    .dm_d_pt(dm_d_pt),
    .dm_rho_valid(dm_rho_valid),
    .dm_rho_hdl(dm_rho_hdl),
    .dm_rho(dm_rho),
    .dm_pass_done(dm_pass_done),
    .dm_pass_hdl(dm_pass_hdl),
    .dm_pass_final(dm_pass_final),
    .dm_ev_sat(dm_ev_sat),
    .m_llr_tvalid(m_llr_tvalid),
    .m_llr_tready(m_llr_tready),
    .m_llr_tdata(m_llr_tdata),
    .m_llr_tid(m_llr_tid),
    .m_llr_tuser(m_llr_tuser),
    .m_llr_tlast(m_llr_tlast),
    .rsv(dm_rsv_q),
    .fire_s12(dm_fire_s12),
    .final_s12(dm_final_s12),
    .act_s12(dm_act_s12),
    .emit(dm_emit),
    .mod_s12(dm_mod_s12),
    .ncode_s12(dm_ncode_s12),
    .c_s12(dm_c_s12),
    .n_s12(dm_n_s12),
    .beat_valid(dm_beat_valid),
    .beat0(dm_beat[0]),
    .beat1(dm_beat[1]),
    .wb_word(dm_wb_word),
    .wb_pend(dm_wb_pend_q),
    .final_done(dm_final_done_q),
    .ff_words(u_fifo.ff_words_q),
    .ff_word_valid(u_fifo.ff_word_valid_q),
    .ff_complete(u_fifo.ff_complete),
    .ff_rd_go(u_fifo.ff_rd_go),
    .ff_rd_pend(u_fifo.ff_rd_pend_q),
    .ff_out_valid(u_fifo.ff_out_valid_q),
    .ff_out_wr(u_fifo.ff_out_wr_q),
    .rho_start(u_rho.rho_in_valid && u_rho.rho_in_last),
    .rho_busy(u_rho.rho_busy_q)
);
