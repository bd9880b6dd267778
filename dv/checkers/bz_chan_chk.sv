// Assertions on the channel loader's stream, cursor handshake, plane and G buffer ownership
module bz_chan_chk (
    clk,
    rst_n,
    s_chn_tvalid,
    s_chn_tready,
    ctrl_ld_valid,
    chan_ld_done,
    chan_ld_erased,
    chan_ld_plane,
    chan_ld_gbuf,
    chan_ev_chan_err,
    mf_h_rd_en,
    mf_h_rd_plane,
    mf_gexp_rd_en,
    mf_gexp_rd_buf,
    mf_plane_release,
    mf_plane_release_idx,
    seq_g_rd_en,
    seq_g_rd_buf,
    seq_gbuf_release,
    seq_gbuf_release_idx,
    state,
    packet,
    edge_valid,
    buf_count,
    ncode,
    plane,
    gbuf,
    plane_busy,
    gbuf_busy,
    bank_write,
    gram_busy,
    norm_pend,
    norm_write,
    norm_write_gbuf,
    norm_max0,
    norm_max1,
    norm_max_valid
);

  `include "bz_defs.vh"
  `include "bz_chan.vh"

  input logic clk;
  input logic rst_n;
  input logic s_chn_tvalid;
  input logic s_chn_tready;
  input logic ctrl_ld_valid;
  input logic chan_ld_done;
  input logic chan_ld_erased;
  input logic chan_ld_plane;
  input logic [CHAN_GBUF_W-1:0] chan_ld_gbuf;
  input logic chan_ev_chan_err;
  input logic mf_h_rd_en;
  input logic mf_h_rd_plane;
  input logic mf_gexp_rd_en;
  input logic [CHAN_GBUF_W-1:0] mf_gexp_rd_buf;
  input logic mf_plane_release;
  input logic mf_plane_release_idx;
  input logic seq_g_rd_en;
  input logic [CHAN_GBUF_W-1:0] seq_g_rd_buf;
  input logic seq_gbuf_release;
  input logic [CHAN_GBUF_W-1:0] seq_gbuf_release_idx;
  input logic [2:0] state;
  input logic packet;
  input logic edge_valid;
  input logic [CHAN_FIFO_AW:0] buf_count;
  input logic [1:0] ncode;
  input logic plane;
  input logic [CHAN_GBUF_W-1:0] gbuf;
  input logic [BZ_NPLANE-1:0] plane_busy;
  input logic [BZ_NGBUF-1:0] gbuf_busy;
  input logic bank_write;
  input logic gram_busy;
  input logic [CHAN_PEND_W-1:0] norm_pend;
  input logic norm_write;
  input logic [CHAN_GBUF_W-1:0] norm_write_gbuf;
  input logic [BZ_GACC_W-1:0] norm_max0;
  input logic [BZ_GACC_W-1:0] norm_max1;
  input logic norm_max_valid;

  localparam logic [CHAN_GBUF_W-1:0] NGBUF = CHAN_GBUF_W'(BZ_NGBUF);
  localparam logic [BZ_GACC_W-1:0] DIAG_LIMIT = BZ_GACC_W'(1) << 30;

  logic loading;
  logic [8:0] words_q;

  assign loading = (state != CHAN_LD_IDLE);

  // G words written since the last report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (chan_ld_done) begin
      words_q <= norm_write ? 9'd1 : 9'd0;
    end else if (norm_write) begin
      words_q <= words_q + 1'b1;
    end
  end

  // Stream
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_chn_tready);

  // A beat is taken only when the edge register frees this cycle, and the
  // edge beat waits while the FIFO is full
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_chn_tready |-> buf_count != CHAN_FIFO_DEPTH);

  a_edge_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_valid && buf_count == CHAN_FIFO_DEPTH |=> edge_valid);

  a_first_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_chn_tvalid && s_chn_tready && !packet |-> state == CHAN_LD_OPEN);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_chn_tready, chan_ld_done, chan_ev_chan_err}
  ));

  // Cursor handshake
  a_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n) chan_ld_done |-> ctrl_ld_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) chan_ld_done |=> !chan_ld_done);

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_ld_done |-> !gram_busy && norm_pend == '0 && !bank_write);

  a_done_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_ld_done |-> chan_ld_plane == plane && chan_ld_gbuf == gbuf &&
      plane_busy[chan_ld_plane] && gbuf_busy[chan_ld_gbuf]);

  a_done_gbuf_range :
  assert property (@(posedge clk) disable iff (!rst_n) chan_ld_gbuf < NGBUF);

  a_done_all_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_ld_done && !chan_ld_erased |-> words_q == (9'd64 << ncode));

  // Ownership. The slot being loaded holds its plane and G buffer, and
  // nobody reads what the loader writes
  a_slot_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading |-> plane_busy[plane] && gbuf_busy[gbuf]);

  a_plane_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_plane_release |-> plane_busy[mf_plane_release_idx] &&
      !(loading && mf_plane_release_idx == plane));

  a_gbuf_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_gbuf_release |-> seq_gbuf_release_idx < NGBUF && gbuf_busy[seq_gbuf_release_idx] &&
      !(loading && seq_gbuf_release_idx == gbuf));

  a_h_read_other_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_h_rd_en && loading |-> mf_h_rd_plane != plane);

  a_g_read_other_buf :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_g_rd_en |-> seq_g_rd_buf < NGBUF && !(norm_write && seq_g_rd_buf == norm_write_gbuf));

  a_gexp_read_other_buf :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_gexp_rd_en |-> mf_gexp_rd_buf < NGBUF &&
      !(norm_write && mf_gexp_rd_buf == norm_write_gbuf));

  // Twelve-bit estimates keep every diagonal below 2^30
  a_diag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_max_valid |-> norm_max0 < DIAG_LIMIT && norm_max1 < DIAG_LIMIT);

  a_norm_pend :
  assert property (@(posedge clk) disable iff (!rst_n) norm_pend <= CHAN_PEND_W'(2));

endmodule

bind bz_chan bz_chan_chk u_bz_chan_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_chn_tvalid(s_chn_tvalid),
    .s_chn_tready(s_chn_tready),
    .ctrl_ld_valid(ctrl_ld_valid),
    .chan_ld_done(chan_ld_done),
    .chan_ld_erased(chan_ld_erased),
    .chan_ld_plane(chan_ld_plane),
    .chan_ld_gbuf(chan_ld_gbuf),
    .chan_ev_chan_err(chan_ev_chan_err),
    .mf_h_rd_en(mf_h_rd_en),
    .mf_h_rd_plane(mf_h_rd_plane),
    .mf_gexp_rd_en(mf_gexp_rd_en),
    .mf_gexp_rd_buf(mf_gexp_rd_buf),
    .mf_plane_release(mf_plane_release),
    .mf_plane_release_idx(mf_plane_release_idx),
    .seq_g_rd_en(seq_g_rd_en),
    .seq_g_rd_buf(seq_g_rd_buf),
    .seq_gbuf_release(seq_gbuf_release),
    .seq_gbuf_release_idx(seq_gbuf_release_idx),
    .state(chan_state_q),
    .packet(chan_pkt_q),
    .edge_valid(chan_edge_valid_q),
    .buf_count(chan_buf_count_q),
    .ncode(chan_ncode_q),
    .plane(chan_plane_q),
    .gbuf(chan_gbuf_q),
    .plane_busy(chan_plane_busy_q),
    .gbuf_busy(chan_gbuf_busy_q),
    .bank_write(chan_wr_q),
    .gram_busy(chan_gram_busy),
    .norm_pend(chan_norm_pend_q),
    .norm_write(chan_norm_wr_valid),
    .norm_write_gbuf(u_norm.norm_gbuf_s6),
    .norm_max0(u_norm.norm_quad0_s2),
    .norm_max1(u_norm.norm_quad1_s2),
    .norm_max_valid(u_norm.norm_valid_s2)
);
