// Assertions on the ingress stream, z buffer ownership and block handover of the matched filter
module bz_mf_chk (
    clk,
    rst_n,
    s_ant_tvalid,
    s_ant_tready,
    ctrl_in_valid,
    ctrl_in_desc,
    ctrl_in_erased,
    ctrl_in_plane,
    ctrl_in_gbuf,
    mf_in_done,
    mf_ev_ant_err,
    mf_h_rd_en,
    mf_h_rd_plane,
    mf_gexp_rd_en,
    mf_gexp_rd_buf,
    mf_plane_release,
    mf_plane_release_idx,
    seq_zb_free,
    seq_zb_idx,
    mf_zb_take,
    mf_z_wr_en,
    mf_z_wr_buf,
    mf_z_wr_addr,
    seq_blk_ready,
    mf_blk_valid,
    mf_blk_ctx,
    mf_blk_zbuf,
    packet,
    waiting,
    spare_valid,
    spare_idx,
    blk_zbuf,
    ctx_push,
    ctx_push_ready
);

  `include "bz_defs.vh"
  `include "bz_mf.vh"

  input logic clk;
  input logic rst_n;
  input logic s_ant_tvalid;
  input logic s_ant_tready;
  input logic ctrl_in_valid;
  input logic [BZ_DESC_W-1:0] ctrl_in_desc;
  input logic ctrl_in_erased;
  input logic ctrl_in_plane;
  input logic [MF_GBUF_W-1:0] ctrl_in_gbuf;
  input logic mf_in_done;
  input logic mf_ev_ant_err;
  input logic mf_h_rd_en;
  input logic mf_h_rd_plane;
  input logic mf_gexp_rd_en;
  input logic [MF_GBUF_W-1:0] mf_gexp_rd_buf;
  input logic mf_plane_release;
  input logic mf_plane_release_idx;
  input logic seq_zb_free;
  input logic [MF_ZBUF_W-1:0] seq_zb_idx;
  input logic mf_zb_take;
  input logic mf_z_wr_en;
  input logic [MF_ZBUF_W-1:0] mf_z_wr_buf;
  input logic [MF_K_W-1:0] mf_z_wr_addr;
  input logic seq_blk_ready;
  input logic mf_blk_valid;
  input logic [BZ_BCTX_W-1:0] mf_blk_ctx;
  input logic [MF_ZBUF_W-1:0] mf_blk_zbuf;
  input logic packet;
  input logic waiting;
  input logic spare_valid;
  input logic [MF_ZBUF_W-1:0] spare_idx;
  input logic [MF_ZBUF_W-1:0] blk_zbuf;
  input logic ctx_push;
  input logic ctx_push_ready;

  logic [BZ_NZBUF-1:0] owned_q;
  logic [BZ_BLK_W-1:0] next_blk_q;
  logic [MF_K_W:0] n_cur;
  logic ctx_last;
  logic ctx_erase;
  logic [BZ_BLK_W-1:0] ctx_blk;

  assign n_cur = (MF_K_W + 1)'(64) << ctrl_in_desc[BZ_D_NCODE_LSB+:2];
  assign ctx_last = mf_blk_ctx[BZ_C_LAST_BIT];
  assign ctx_erase = mf_blk_ctx[BZ_C_ERASE_BIT];
  assign ctx_blk = mf_blk_ctx[BZ_C_BLK_LSB+:BZ_BLK_W];

  // z buffers held by the matched filter, from the take to the handover
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      next_blk_q <= '0;
    end else begin
      if (mf_blk_valid && !ctx_erase) begin
        owned_q[mf_blk_zbuf] <= 1'b0;
      end
      if (mf_zb_take) begin
        owned_q[seq_zb_idx] <= 1'b1;
      end
      if (mf_blk_valid) begin
        next_blk_q <= ctx_last ? '0 : ctx_blk + 1'b1;
      end
    end
  end

  // Stream
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_ant_tready);

  a_first_beat_resources :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ant_tvalid && s_ant_tready && !packet |->
      ctrl_in_valid && (seq_zb_free && !mf_zb_take || spare_valid));

  // Ready follows the wait for a descriptor one cycle late
  a_wait_closed :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && $past(waiting) |-> !s_ant_tready);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_ant_tready,
        mf_in_done,
        mf_ev_ant_err,
        mf_zb_take,
        mf_z_wr_en,
        mf_blk_valid,
        mf_plane_release,
        mf_h_rd_en,
        mf_gexp_rd_en
      }
  ));

  // Reads only of the slot at the cursor
  a_h_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_h_rd_en |-> ctrl_in_valid && !ctrl_in_erased && mf_h_rd_plane == ctrl_in_plane);

  a_gexp_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_gexp_rd_en |-> ctrl_in_valid && mf_gexp_rd_buf == ctrl_in_gbuf);

  // z buffers
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_zb_take |-> seq_zb_free && !owned_q[seq_zb_idx] && !spare_valid);

  // The take comes a cycle after the claim, so the offer must still be the
  // buffer that the block started with
  a_take_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_zb_take |-> $past(seq_zb_free) && $stable(seq_zb_idx) && seq_zb_idx == blk_zbuf);

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_z_wr_en |-> owned_q[mf_z_wr_buf] && {1'b0, mf_z_wr_addr} < n_cur);

  a_spare_owned :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> owned_q[spare_idx]);

  a_handover_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_blk_valid && !ctx_erase |-> owned_q[mf_blk_zbuf]);

  // Handover
  a_ctx_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_push |-> ctx_push_ready);

  a_handover_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mf_blk_valid |-> seq_blk_ready);

  a_handover_gap :
  assert property (@(posedge clk) disable iff (!rst_n) mf_blk_valid |=> !mf_blk_valid);

  a_handover_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_blk_valid |-> ctrl_in_valid && mf_blk_ctx[BZ_C_DESC_LSB+:BZ_DESC_W] == ctrl_in_desc &&
      mf_blk_ctx[BZ_C_PLANE_BIT] == ctrl_in_plane &&
      mf_blk_ctx[BZ_C_GBUF_LSB+:MF_GBUF_W] == ctrl_in_gbuf && (ctx_erase || !ctrl_in_erased));

  a_handover_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_blk_valid |-> ctx_blk == next_blk_q &&
      ctx_last == (ctx_blk == ctrl_in_desc[BZ_D_NBLK_LSB+:BZ_BLK_W] - 1'b1));

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) mf_in_done |-> $past(
      mf_blk_valid && ctx_last
  ) && ctrl_in_valid);

  a_release_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) mf_plane_release == mf_in_done);

  a_release_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_plane_release |-> mf_plane_release_idx == $past(
      mf_blk_ctx[BZ_C_PLANE_BIT]
  ));

endmodule

bind bz_mf bz_mf_chk u_bz_mf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_ant_tvalid(s_ant_tvalid),
    .s_ant_tready(s_ant_tready),
    .ctrl_in_valid(ctrl_in_valid),
    .ctrl_in_desc(ctrl_in_desc),
    .ctrl_in_erased(ctrl_in_erased),
    .ctrl_in_plane(ctrl_in_plane),
    .ctrl_in_gbuf(ctrl_in_gbuf),
    .mf_in_done(mf_in_done),
    .mf_ev_ant_err(mf_ev_ant_err),
    .mf_h_rd_en(mf_h_rd_en),
    .mf_h_rd_plane(mf_h_rd_plane),
    .mf_gexp_rd_en(mf_gexp_rd_en),
    .mf_gexp_rd_buf(mf_gexp_rd_buf),
    .mf_plane_release(mf_plane_release),
    .mf_plane_release_idx(mf_plane_release_idx),
    .seq_zb_free(seq_zb_free),
    .seq_zb_idx(seq_zb_idx),
    .mf_zb_take(mf_zb_take),
    .mf_z_wr_en(mf_z_wr_en),
    .mf_z_wr_buf(mf_z_wr_buf),
    .mf_z_wr_addr(mf_z_wr_addr),
    .seq_blk_ready(seq_blk_ready),
    .mf_blk_valid(mf_blk_valid),
    .mf_blk_ctx(mf_blk_ctx),
    .mf_blk_zbuf(mf_blk_zbuf),
    .packet(mf_pkt_q),
    .waiting(mf_state_q == MF_ST_SLOT && !ctrl_in_valid),
    .spare_valid(mf_spare_valid_q),
    .spare_idx(mf_spare_idx_q),
    .blk_zbuf(mf_blk_zbuf_q),
    .ctx_push(mf_blk_end),
    .ctx_push_ready(mf_ctxq_in_ready)
);
