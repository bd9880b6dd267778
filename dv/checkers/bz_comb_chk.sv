// Assertions on the combiner's streams, cursors, z buffers and handover
module bz_comb_chk (
    clk,
    rst_n,
    s_ru_tvalid,
    s_ru_tready,
    ctrl_ld_valid,
    ctrl_ld_desc,
    comb_ld_done,
    ctrl_in_valid,
    ctrl_in_desc,
    ctrl_in_erased,
    ctrl_in_plane,
    ctrl_in_gbuf,
    comb_in_done,
    comb_ev_late,
    comb_ev_frame,
    comb_norm_valid,
    comb_norm_gbuf,
    comb_gexp_rd_en,
    comb_gexp_rd_buf,
    seq_zb_free,
    seq_zb_idx,
    comb_zb_take,
    comb_z_wr_en,
    comb_z_wr_buf,
    comb_z_wr_addr,
    seq_blk_ready,
    comb_blk_valid,
    comb_blk_ctx,
    comb_blk_zbuf,
    lane_pop,
    lane_head,
    lane_data,
    al_wait,
    al_kind_z,
    absent,
    in_open,
    in_tag,
    in_blk,
    tail_tag,
    queue_nblk,
    ld_state,
    ld_tag,
    ld_claim,
    gbuf_ptr,
    gbuf_busy,
    norm_pend,
    spare_valid,
    spare_idx,
    ctx_push,
    ctx_push_ready,
    late_timeout,
    al_pay,
    al_start,
    al_expire,
    lane_g_hit,
    lane_g_past,
    lane_z_hit,
    lane_z_past,
    lane_pay_valid,
    lane_discarding
);

  `include "bz_defs.vh"
  `include "bz_comb.vh"

  input logic clk;
  input logic rst_n;
  input logic [BZ_NRU-1:0] s_ru_tvalid;
  input logic [BZ_NRU-1:0] s_ru_tready;
  input logic ctrl_ld_valid;
  input logic [BZ_DESC_W-1:0] ctrl_ld_desc;
  input logic comb_ld_done;
  input logic ctrl_in_valid;
  input logic [BZ_DESC_W-1:0] ctrl_in_desc;
  input logic ctrl_in_erased;
  input logic ctrl_in_plane;
  input logic [COMB_GBUF_W-1:0] ctrl_in_gbuf;
  input logic comb_in_done;
  input logic [BZ_NRU-1:0] comb_ev_late;
  input logic [BZ_NRU-1:0] comb_ev_frame;
  input logic comb_norm_valid;
  input logic [COMB_GBUF_W-1:0] comb_norm_gbuf;
  input logic comb_gexp_rd_en;
  input logic [COMB_GBUF_W-1:0] comb_gexp_rd_buf;
  input logic seq_zb_free;
  input logic [COMB_ZBUF_W-1:0] seq_zb_idx;
  input logic comb_zb_take;
  input logic comb_z_wr_en;
  input logic [COMB_ZBUF_W-1:0] comb_z_wr_buf;
  input logic [COMB_K_W-1:0] comb_z_wr_addr;
  input logic seq_blk_ready;
  input logic comb_blk_valid;
  input logic [BZ_BCTX_W-1:0] comb_blk_ctx;
  input logic [COMB_ZBUF_W-1:0] comb_blk_zbuf;
  input logic [BZ_NRU-1:0] lane_pop;
  input logic [BZ_NRU-1:0] lane_head;
  input logic [BZ_NRU*BZ_RU_W-1:0] lane_data;
  input logic al_wait;
  input logic al_kind_z;
  input logic [BZ_NRU-1:0] absent;
  input logic in_open;
  input logic [BZ_TAG_W-1:0] in_tag;
  input logic [BZ_BLK_W-1:0] in_blk;
  input logic [BZ_TAG_W-1:0] tail_tag;
  input logic [BZ_QDEPTH*BZ_BLK_W-1:0] queue_nblk;
  input logic [1:0] ld_state;
  input logic [BZ_TAG_W-1:0] ld_tag;
  input logic ld_claim;
  input logic [COMB_GBUF_W-1:0] gbuf_ptr;
  input logic [BZ_NGBUF-1:0] gbuf_busy;
  input logic [COMB_PEND_W-1:0] norm_pend;
  input logic spare_valid;
  input logic [COMB_ZBUF_W-1:0] spare_idx;
  input logic ctx_push;
  input logic ctx_push_ready;
  input logic [BZ_CNT_W-1:0] late_timeout;
  input logic al_pay;
  input logic al_start;
  input logic al_expire;
  input logic [BZ_NRU-1:0] lane_g_hit;
  input logic [BZ_NRU-1:0] lane_g_past;
  input logic [BZ_NRU-1:0] lane_z_hit;
  input logic [BZ_NRU-1:0] lane_z_past;
  input logic [BZ_NRU-1:0] lane_pay_valid;
  input logic [BZ_NRU-1:0] lane_discarding;

  logic [BZ_NZBUF-1:0] owned_q;
  logic [BZ_BLK_W-1:0] next_blk_q;
  logic [COMB_K_W:0] n_cur;
  logic ctx_last;
  logic ctx_erase;
  logic [BZ_BLK_W-1:0] ctx_blk;

  assign n_cur = (COMB_K_W + 1)'(64) << ctrl_in_desc[BZ_D_NCODE_LSB+:2];
  assign ctx_last = comb_blk_ctx[BZ_C_LAST_BIT];
  assign ctx_erase = comb_blk_ctx[BZ_C_ERASE_BIT];
  assign ctx_blk = comb_blk_ctx[BZ_C_BLK_LSB+:BZ_BLK_W];

  // z buffers held by the combiner: taken, then handed over with a block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      next_blk_q <= '0;
    end else begin
      if (comb_blk_valid && !ctx_erase) begin
        owned_q[comb_blk_zbuf] <= 1'b0;
      end
      if (comb_zb_take) begin
        owned_q[seq_zb_idx] <= 1'b1;
      end
      if (comb_blk_valid) begin
        next_blk_q <= ctx_last ? '0 : ctx_blk + 1'b1;
      end
    end
  end

  // Streams
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> s_ru_tready == '0);

  a_lockstep_pop :
  assert property (@(posedge clk) disable iff (!rst_n) lane_pop == '0 || lane_pop == '1);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_ru_tready,
        comb_ld_done,
        comb_in_done,
        comb_ev_late,
        comb_ev_frame,
        comb_norm_valid,
        comb_gexp_rd_en,
        comb_zb_take,
        comb_z_wr_en,
        comb_blk_valid
      }
  ));

  // Frame order and absent units
  a_next_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_wait |-> (al_kind_z ? in_open : !in_open && ld_state == COMB_LD_OPEN && ld_tag == in_tag));

  // Progress. The next frame is awaited from the first cycle in which a unit
  // shows it or a later one, or in which exactly one unit is not absent. It
  // starts or is erased within 18N + 1 + LATE_TIMEOUT + 3 cycles of that
  // cycle, and within LATE_TIMEOUT + 2 cycles of the first cycle in which a
  // unit shows it, or a unit shows a later one or exactly one unit is not
  // absent while no lane discards. Cycles in which the sequencer holds back a
  // z buffer or a context slot are not counted. A started frame beats or ends
  // within LATE_TIMEOUT + 1 cycles of its last beat.
  localparam integer WAIT_W = BZ_CNT_W + 2;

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
  logic [1:0] ncode;
  logic [WAIT_W-1:0] age_max;
  logic [WAIT_W-1:0] wait_q;
  logic [WAIT_W-1:0] quick_q;
  logic [WAIT_W-1:0] stall_q;

  assign present = ~absent;
  assign g_next = !in_open && ld_state == COMB_LD_OPEN && ld_tag == in_tag;
  assign kind_z = al_wait ? al_kind_z : in_open;
  assign waiting = al_wait || (!al_pay && (in_open || g_next));
  assign shows = kind_z ? lane_z_hit : lane_g_hit;
  assign ahead = kind_z ? lane_z_past : lane_g_past;
  assign alone = present != '0 && (present & (present - 1'b1)) == '0;
  assign awaited = waiting && ((|(shows | ahead)) || alone);
  assign quick = waiting && ((|shows) || (((|ahead) || alone) && !(|lane_discarding)));
  assign held = al_wait && al_kind_z &&
      !(ctx_push_ready && (ctrl_in_erased || spare_valid || seq_zb_free));
  assign beat = al_pay && (&lane_pay_valid);
  assign ncode = kind_z ? ctrl_in_desc[BZ_D_NCODE_LSB+:2] : ctrl_ld_desc[BZ_D_NCODE_LSB+:2];
  assign age_max = WAIT_W'(18 * 64 + 1) + (WAIT_W'(18 * 64) << ncode) - WAIT_W'(18 * 64);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= '0;
      quick_q <= '0;
      stall_q <= '0;
    end else begin
      if (al_start || al_expire || !(awaited || (al_wait && wait_q != '0))) begin
        wait_q <= '0;
      end else if (!held && !(&wait_q)) begin
        wait_q <= wait_q + 1'b1;
      end
      if (al_start || al_expire || !(quick || (al_wait && quick_q != '0))) begin
        quick_q <= '0;
      end else if (!held && !(&quick_q)) begin
        quick_q <= quick_q + 1'b1;
      end
      if (!al_pay || beat) begin
        stall_q <= '0;
      end else if (!(&stall_q)) begin
        stall_q <= stall_q + 1'b1;
      end
    end
  end

  a_wait_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_wait |-> wait_q <= age_max + WAIT_W'(late_timeout) + 2'd3);

  a_wait_quick :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_wait |-> quick_q <= WAIT_W'(late_timeout) + 2'd2);

  a_pay_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_pay |-> stall_q <= WAIT_W'(late_timeout));

  a_absent_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (absent & $past(lane_head)) == '0);

  // With all four units absent no frame is awaited until a header shows, and
  // the first header clears every mark
  a_wait_present :
  assert property (@(posedge clk) disable iff (!rst_n) al_wait |-> absent != '1);

  a_absent_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      absent == '1 && lane_head != '0 |=> absent == '0);

  // A z header whose block is not below the block count of the queued slot
  // that its tag names, at or after the ingress slot, is a framing error and
  // never the awaited or a later frame. The combiner sees the queue one cycle
  // late.
  logic [BZ_TAG_W-1:0] tail_tag_q;
  logic [BZ_QDEPTH*BZ_BLK_W-1:0] queue_nblk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_tag_q   <= '0;
      queue_nblk_q <= '0;
    end else begin
      tail_tag_q   <= tail_tag;
      queue_nblk_q <= queue_nblk;
    end
  end

  for (genvar r = 0; r < BZ_NRU; r++) begin : g_frame
    logic [BZ_TAG_W-1:0] tag;
    logic [BZ_BLK_W-1:0] blk;
    logic [BZ_TAG_W-1:0] from_in;
    logic [BZ_TAG_W-1:0] to_tail;
    logic stale;
    logic over;

    assign tag = lane_data[r*BZ_RU_W+BZ_RU_TAG_LSB+:BZ_TAG_W];
    assign blk = lane_data[r*BZ_RU_W+BZ_RU_BLK_LSB+:BZ_BLK_W];
    assign from_in = tag - in_tag;
    assign to_tail = tail_tag_q - tag;
    assign stale = from_in[BZ_TAG_W-1] || (from_in == '0 && blk < in_blk);
    assign over = lane_head[r] && lane_data[r*BZ_RU_W+:2] == BZ_RU_KIND_Z && !stale &&
        to_tail != '0 && to_tail <= BZ_QDEPTH && blk >= queue_nblk_q[tag[1:0]*BZ_BLK_W+:BZ_BLK_W];

    a_bad_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        over |-> !(lane_g_hit[r] || lane_g_past[r] || lane_z_hit[r] || lane_z_past[r]) ##1
        comb_ev_frame[r]);
  end

  // Loader
  a_ld_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_state != COMB_LD_IDLE |-> ctrl_ld_valid && ld_tag == ctrl_ld_desc[BZ_D_TAG_LSB+:BZ_TAG_W]);

  a_ld_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) ld_claim |-> !gbuf_busy[gbuf_ptr]);

  a_ld_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_ld_done |-> ctrl_ld_valid && norm_pend == '0);

  a_norm_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_norm_valid |-> ld_state != COMB_LD_IDLE && gbuf_busy[comb_norm_gbuf]);

  a_gexp_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_gexp_rd_en |-> ctrl_in_valid && !ctrl_in_erased && comb_gexp_rd_buf == ctrl_in_gbuf);

  // z buffers
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_zb_take |-> seq_zb_free && !owned_q[seq_zb_idx] && !spare_valid);

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_z_wr_en |-> owned_q[comb_z_wr_buf] && {1'b0, comb_z_wr_addr} < n_cur);

  a_spare_owned :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> owned_q[spare_idx]);

  a_handover_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_blk_valid && !ctx_erase |-> owned_q[comb_blk_zbuf]);

  // Handover
  a_ctx_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_push |-> ctx_push_ready);

  a_handover_ready :
  assert property (@(posedge clk) disable iff (!rst_n) comb_blk_valid |-> seq_blk_ready);

  // The combiner reads ready a cycle late, so only a handover may clear it
  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_blk_ready && !comb_blk_valid |=> seq_blk_ready);

  a_handover_gap :
  assert property (@(posedge clk) disable iff (!rst_n) comb_blk_valid |=> !comb_blk_valid);

  a_handover_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_blk_valid |-> ctrl_in_valid && comb_blk_ctx[BZ_C_DESC_LSB+:BZ_DESC_W] == ctrl_in_desc &&
      comb_blk_ctx[BZ_C_PLANE_BIT] == ctrl_in_plane &&
      comb_blk_ctx[BZ_C_GBUF_LSB+:COMB_GBUF_W] == ctrl_in_gbuf && (ctx_erase || !ctrl_in_erased));

  a_handover_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_blk_valid |-> ctx_blk == next_blk_q &&
      ctx_last == (ctx_blk == ctrl_in_desc[BZ_D_NBLK_LSB+:BZ_BLK_W] - 1'b1));

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) comb_in_done |-> $past(
      comb_blk_valid && ctx_last
  ) && ctrl_in_valid);

endmodule

bind bz_comb bz_comb_chk u_bz_comb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_ru_tvalid(s_ru_tvalid),
    .s_ru_tready(s_ru_tready),
    .ctrl_ld_valid(ctrl_ld_valid),
    .ctrl_ld_desc(ctrl_ld_desc),
    .comb_ld_done(comb_ld_done),
    .ctrl_in_valid(ctrl_in_valid),
    .ctrl_in_desc(ctrl_in_desc),
    .ctrl_in_erased(ctrl_in_erased),
    .ctrl_in_plane(ctrl_in_plane),
    .ctrl_in_gbuf(ctrl_in_gbuf),
    .comb_in_done(comb_in_done),
    .comb_ev_late(comb_ev_late),
    .comb_ev_frame(comb_ev_frame),
    .comb_norm_valid(comb_norm_valid),
    .comb_norm_gbuf(comb_norm_gbuf),
    .comb_gexp_rd_en(comb_gexp_rd_en),
    .comb_gexp_rd_buf(comb_gexp_rd_buf),
    .seq_zb_free(seq_zb_free),
    .seq_zb_idx(seq_zb_idx),
    .comb_zb_take(comb_zb_take),
    .comb_z_wr_en(comb_z_wr_en),
    .comb_z_wr_buf(comb_z_wr_buf),
    .comb_z_wr_addr(comb_z_wr_addr),
    .seq_blk_ready(seq_blk_ready),
    .comb_blk_valid(comb_blk_valid),
    .comb_blk_ctx(comb_blk_ctx),
    .comb_blk_zbuf(comb_blk_zbuf),
    .lane_pop(comb_lane_pop),
    .lane_head(comb_lane_head),
    .lane_data(comb_lane_data),
    .al_wait(comb_al_wait),
    .al_kind_z(comb_al_kind_z_q),
    .absent(comb_absent_q),
    .in_open(comb_in_open),
    .in_tag(comb_in_tag_q),
    .in_blk(comb_in_blk_q),
    .tail_tag(ctrl_tail_tag),
    .queue_nblk(ctrl_queue_nblk),
    .ld_state(comb_ld_state_q),
    .ld_tag(comb_ld_tag_q),
    .ld_claim(comb_ld_claim),
    .gbuf_ptr(comb_gbuf_ptr_q),
    .gbuf_busy(comb_gbuf_busy_q),
    .norm_pend(comb_norm_pend_q),
    .spare_valid(comb_spare_valid_q),
    .spare_idx(comb_spare_idx_q),
    .ctx_push(comb_close_z),
    .ctx_push_ready(comb_ctxq_in_ready),
    .late_timeout(ctrl_late_timeout),
    .al_pay(comb_al_pay),
    .al_start(comb_start),
    .al_expire(comb_expire),
    .lane_g_hit(comb_lane_g_hit),
    .lane_g_past(comb_lane_g_past),
    .lane_z_hit(comb_lane_z_hit),
    .lane_z_past(comb_lane_z_past),
    .lane_pay_valid(comb_lane_pay_valid),
    .lane_discarding(comb_lane_discarding)
);
