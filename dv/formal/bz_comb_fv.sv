// Formal harness of the combiner's progress rule
module bz_comb_fv (
    clk,
    rst_n,
    ru_valid,
    ru_data,
    ru_last,
    push,
    timeout,
    nblk,
    mask,
    in_erased,
    in_gbuf,
    gbuf_release,
    gbuf_release_idx,
    zb_free,
    zb_idx,
    blk_ready,
    gexp_data
);

  `include "bz_defs.vh"
  `include "bz_comb.vh"

  input logic clk;
  input logic rst_n;
  input logic [BZ_NRU-1:0] ru_valid;
  input logic [BZ_NRU*BZ_RU_W-1:0] ru_data;
  input logic [BZ_NRU-1:0] ru_last;
  input logic push;
  input logic [1:0] timeout;
  input logic [BZ_BLK_W-1:0] nblk;
  input logic [BZ_NUSR-1:0] mask;
  input logic in_erased;
  input logic [1:0] in_gbuf;
  input logic gbuf_release;
  input logic [1:0] gbuf_release_idx;
  input logic zb_free;
  input logic [1:0] zb_idx;
  input logic blk_ready;
  input logic [BZ_GEXP_W-1:0] gexp_data;


  localparam integer NORM_LAT = 6;
  localparam integer GO_BUS_W = 2 * BZ_NOFF * COMB_G_W;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Slot settings and the timeout hold still; at most two blocks a slot
  logic [1:0] timeout_q;
  logic [BZ_BLK_W-1:0] nblk_q;
  logic [BZ_NUSR-1:0] mask_q;
  logic erased_q;

  always_ff @(posedge clk) begin
    timeout_q <= timeout;
    nblk_q <= nblk;
    mask_q <= mask;
    erased_q <= in_erased;
  end

  always_comb begin
    assume (nblk == 1 || nblk == 2);
    if (started) begin
      assume (timeout == timeout_q);
      assume (nblk == nblk_q);
      assume (mask == mask_q);
      assume (in_erased == erased_q);
    end
  end

  // Descriptor queue cursors: the tail moves on a push while fewer than four
  // slots wait, the loader and ingress views on the combiner's done pulses
  logic [BZ_TAG_W-1:0] tail_q;
  logic [BZ_TAG_W-1:0] ld_q;
  logic [BZ_TAG_W-1:0] in_q;
  logic ld_done;
  logic in_done;
  logic [BZ_TAG_W-1:0] queued;

  assign queued = tail_q - in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      ld_q <= '0;
      in_q <= '0;
    end else begin
      if (push && queued < 4) tail_q <= tail_q + 1'b1;
      if (ld_done) ld_q <= ld_q + 1'b1;
      if (in_done) in_q <= in_q + 1'b1;
    end
  end

  logic ld_valid;
  logic in_valid;
  logic [BZ_DESC_W-1:0] ld_desc;
  logic [BZ_DESC_W-1:0] in_desc;

  assign ld_valid = (ld_q != tail_q);
  assign in_valid = (in_q != ld_q);

  always_comb begin
    ld_desc = '0;
    ld_desc[BZ_D_NCODE_LSB+:2] = BZ_N64;
    ld_desc[BZ_D_NBLK_LSB+:BZ_BLK_W] = nblk_q;
    ld_desc[BZ_D_MASK_LSB+:BZ_NUSR] = mask_q;
    in_desc = ld_desc;
    ld_desc[BZ_D_TAG_LSB+:BZ_TAG_W] = ld_q;
    in_desc[BZ_D_TAG_LSB+:BZ_TAG_W] = in_q;
  end

  // Normalize path: writes a subcarrier a fixed time after it enters
  logic norm_valid;
  logic [NORM_LAT-1:0] norm_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) norm_pipe_q <= '0;
    else norm_pipe_q <= {norm_pipe_q[NORM_LAT-2:0], norm_valid};
  end

  logic [BZ_NRU-1:0] ru_ready;
  logic ld_erased;
  logic ld_plane;
  logic [1:0] ld_gbuf;
  logic [BZ_NRU-1:0] ev_late;
  logic [BZ_NRU-1:0] ev_frame;
  logic [BZ_NUSR*COMB_G_W-1:0] norm_gd;
  logic [GO_BUS_W-1:0] norm_go;
  logic [BZ_NUSR-1:0] norm_mask;
  logic [COMB_K_W-1:0] norm_k;
  logic [1:0] norm_gbuf;
  logic gexp_rd_en;
  logic [1:0] gexp_rd_buf;
  logic [COMB_K_W-1:0] gexp_rd_addr;
  logic zb_take;
  logic z_wr_en;
  logic [1:0] z_wr_buf;
  logic [COMB_K_W-1:0] z_wr_addr;
  logic [BZ_Z_W-1:0] z_wr_data;
  logic blk_valid;
  logic [BZ_BCTX_W-1:0] blk_ctx;
  logic [1:0] blk_zbuf;

  bz_comb dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_ru_tvalid(ru_valid),
      .s_ru_tready(ru_ready),
      .s_ru_tdata(ru_data),
      .s_ru_tlast(ru_last),
      .ctrl_ld_valid(ld_valid),
      .ctrl_ld_desc(ld_desc),
      .comb_ld_done(ld_done),
      .comb_ld_erased(ld_erased),
      .comb_ld_plane(ld_plane),
      .comb_ld_gbuf(ld_gbuf),
      .ctrl_in_valid(in_valid),
      .ctrl_in_desc(in_desc),
      .ctrl_in_erased(erased_q),
      .ctrl_in_plane(1'b0),
      .ctrl_in_gbuf(in_gbuf),
      .comb_in_done(in_done),
      .ctrl_tail_tag(tail_q),
      .ctrl_queue_nblk({BZ_QDEPTH{nblk_q}}),
      .ctrl_late_timeout({{(BZ_CNT_W - 2) {1'b0}}, timeout_q}),
      .comb_ev_late(ev_late),
      .comb_ev_frame(ev_frame),
      .comb_norm_valid(norm_valid),
      .comb_norm_gd(norm_gd),
      .comb_norm_go(norm_go),
      .comb_norm_mask(norm_mask),
      .comb_norm_k(norm_k),
      .comb_norm_gbuf(norm_gbuf),
      .chan_norm_wr_valid(norm_pipe_q[NORM_LAT-1]),
      .comb_gexp_rd_en(gexp_rd_en),
      .comb_gexp_rd_buf(gexp_rd_buf),
      .comb_gexp_rd_addr(gexp_rd_addr),
      .chan_gexp_rd_data(gexp_data),
      .seq_gbuf_release(gbuf_release),
      .seq_gbuf_release_idx(gbuf_release_idx),
      .seq_zb_free(zb_free),
      .seq_zb_idx(zb_idx),
      .comb_zb_take(zb_take),
      .comb_z_wr_en(z_wr_en),
      .comb_z_wr_buf(z_wr_buf),
      .comb_z_wr_addr(z_wr_addr),
      .comb_z_wr_data(z_wr_data),
      .seq_blk_ready(blk_ready),
      .comb_blk_valid(blk_valid),
      .comb_blk_ctx(blk_ctx),
      .comb_blk_zbuf(blk_zbuf)
  );

  // The next frame is awaited from the first cycle in which a unit shows it
  // or a later one, or in which exactly one unit is not absent. The quick
  // count starts when a unit shows it, or a unit shows a later one or exactly
  // one unit is not absent while no lane discards. Cycles in which the
  // sequencer holds back a z buffer or a context slot do not count.
  localparam integer AGE_MAX = 18 * 64 + 1;

  logic [1:0] al_state;
  logic [BZ_NRU-1:0] present;
  logic g_next;
  logic kind_z;
  logic waiting;
  logic [BZ_NRU-1:0] shows;
  logic [BZ_NRU-1:0] ahead;
  logic alone;
  logic awaited;
  logic quick;
  logic held;
  logic beat;
  logic leave;

  assign al_state = dut.comb_al_state_q;
  assign present = ~dut.comb_absent_q;
  assign g_next = !dut.comb_in_open && dut.comb_ld_open && dut.comb_ld_tag_q == dut.comb_in_tag_q;
  assign kind_z = (al_state == COMB_AL_WAIT) ? dut.comb_al_kind_z_q : dut.comb_in_open;
  assign waiting = (al_state == COMB_AL_WAIT) ||
      (al_state == COMB_AL_IDLE && (dut.comb_in_open || g_next));
  assign shows = kind_z ? dut.comb_lane_z_hit : dut.comb_lane_g_hit;
  assign ahead = kind_z ? dut.comb_lane_z_past : dut.comb_lane_g_past;
  assign alone = present != '0 && (present & (present - 1'b1)) == '0;
  assign awaited = waiting && ((|(shows | ahead)) || alone);
  assign quick = waiting && ((|shows) || (((|ahead) || alone) && !(|dut.comb_lane_discarding)));
  assign held = (al_state == COMB_AL_WAIT) && dut.comb_al_kind_z_q &&
      !(dut.comb_ctxq_in_ready && (erased_q || dut.comb_spare_valid_q || zb_free));
  assign beat = (al_state == COMB_AL_PAY) && &dut.comb_lane_pay_valid;
  assign leave = dut.comb_start || dut.comb_expire;

  // With all four absent the first header clears every mark
  logic all_return_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) all_return_q <= 1'b0;
    else all_return_q <= (present == '0) && (|dut.comb_lane_head);
  end

  logic [11:0] wait_q;
  logic [11:0] quick_q;
  logic [11:0] stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= '0;
      quick_q <= '0;
      stall_q <= '0;
    end else begin
      if (leave || !(awaited || (al_state == COMB_AL_WAIT && wait_q != '0))) wait_q <= '0;
      else if (!held && wait_q != '1) wait_q <= wait_q + 1'b1;
      if (leave || !(quick || (al_state == COMB_AL_WAIT && quick_q != '0))) quick_q <= '0;
      else if (!held && quick_q != '1) quick_q <= quick_q + 1'b1;
      if (al_state != COMB_AL_PAY || beat) stall_q <= '0;
      else if (stall_q != '1) stall_q <= stall_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && started) begin
      assert (al_state != COMB_AL_WAIT || present != '0);
      assert (!all_return_q || present == '1);
      assert (al_state != COMB_AL_WAIT || wait_q <= AGE_MAX + timeout_q + 3);
      assert (al_state != COMB_AL_WAIT || quick_q <= timeout_q + 2);
      assert (al_state != COMB_AL_PAY || stall_q <= timeout_q);
    end
  end

endmodule
