// Radio-unit combiner of the distributed build.
// Four lanes buffer their streams and classify each frame header against the
// loader cursor (G frames) and the ingress cursor (z frames). The first lane
// to show the next frame in queue order or a later one starts the late timer,
// the four are popped in lockstep once they all show it, and a frame that is
// late, short or long is erased, with the other lanes' copies discarded
// through TLAST. A unit that missed a frame is not waited for until it sends
// again. Summed G goes to the shared normalize path, summed z into the
// sequencer's z buffers, and every block is handed over in order, erased or
// not.
module bz_comb (
    clk,
    rst_n,
    s_ru_tvalid,
    s_ru_tready,
    s_ru_tdata,
    s_ru_tlast,
    ctrl_ld_valid,
    ctrl_ld_desc,
    comb_ld_done,
    comb_ld_erased,
    comb_ld_plane,
    comb_ld_gbuf,
    ctrl_in_valid,
    ctrl_in_desc,
    ctrl_in_erased,
    ctrl_in_plane,
    ctrl_in_gbuf,
    comb_in_done,
    ctrl_tail_tag,
    ctrl_queue_nblk,
    ctrl_late_timeout,
    comb_ev_late,
    comb_ev_frame,
    comb_norm_valid,
    comb_norm_gd,
    comb_norm_go,
    comb_norm_mask,
    comb_norm_k,
    comb_norm_gbuf,
    chan_norm_wr_valid,
    comb_gexp_rd_en,
    comb_gexp_rd_buf,
    comb_gexp_rd_addr,
    chan_gexp_rd_data,
    seq_gbuf_release,
    seq_gbuf_release_idx,
    seq_zb_free,
    seq_zb_idx,
    comb_zb_take,
    comb_z_wr_en,
    comb_z_wr_buf,
    comb_z_wr_addr,
    comb_z_wr_data,
    seq_blk_ready,
    comb_blk_valid,
    comb_blk_ctx,
    comb_blk_zbuf
);

  `include "bz_defs.vh"
  `include "bz_comb.vh"

  localparam integer GO_BUS_W = 2 * BZ_NOFF * COMB_G_W;

  input wire clk;
  input wire rst_n;
  input wire [BZ_NRU-1:0] s_ru_tvalid;
  output wire [BZ_NRU-1:0] s_ru_tready;
  input wire [BZ_NRU*BZ_RU_W-1:0] s_ru_tdata;
  input wire [BZ_NRU-1:0] s_ru_tlast;
  input wire ctrl_ld_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The loader needs only the tag, N and the user mask of the descriptor
  input wire [BZ_DESC_W-1:0] ctrl_ld_desc;
  // verilator lint_on UNUSEDSIGNAL
  output reg comb_ld_done;
  output reg comb_ld_erased;
  output wire comb_ld_plane;
  output reg [COMB_GBUF_W-1:0] comb_ld_gbuf;
  input wire ctrl_in_valid;
  input wire [BZ_DESC_W-1:0] ctrl_in_desc;
  input wire ctrl_in_erased;
  input wire ctrl_in_plane;
  input wire [COMB_GBUF_W-1:0] ctrl_in_gbuf;
  output reg comb_in_done;
  input wire [BZ_TAG_W-1:0] ctrl_tail_tag;
  input wire [BZ_QDEPTH*BZ_BLK_W-1:0] ctrl_queue_nblk;
  input wire [BZ_CNT_W-1:0] ctrl_late_timeout;
  output reg [BZ_NRU-1:0] comb_ev_late;
  output reg [BZ_NRU-1:0] comb_ev_frame;
  output wire comb_norm_valid;
  output wire [BZ_NUSR*COMB_G_W-1:0] comb_norm_gd;
  output wire [GO_BUS_W-1:0] comb_norm_go;
  output wire [BZ_NUSR-1:0] comb_norm_mask;
  output wire [COMB_K_W-1:0] comb_norm_k;
  output wire [COMB_GBUF_W-1:0] comb_norm_gbuf;
  input wire chan_norm_wr_valid;
  output wire comb_gexp_rd_en;
  output wire [COMB_GBUF_W-1:0] comb_gexp_rd_buf;
  output wire [COMB_K_W-1:0] comb_gexp_rd_addr;
  input wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;
  input wire seq_gbuf_release;
  input wire [COMB_GBUF_W-1:0] seq_gbuf_release_idx;
  input wire seq_zb_free;
  input wire [COMB_ZBUF_W-1:0] seq_zb_idx;
  output reg comb_zb_take;
  output wire comb_z_wr_en;
  output wire [COMB_ZBUF_W-1:0] comb_z_wr_buf;
  output wire [COMB_K_W-1:0] comb_z_wr_addr;
  output wire [BZ_Z_W-1:0] comb_z_wr_data;
  input wire seq_blk_ready;
  output wire comb_blk_valid;
  output wire [BZ_BCTX_W-1:0] comb_blk_ctx;
  output wire [COMB_ZBUF_W-1:0] comb_blk_zbuf;

  genvar gr;
  integer r;

  // Loader cursor
  reg [1:0] comb_ld_state_q;
  reg [BZ_TAG_W-1:0] comb_ld_tag_q;
  reg [1:0] comb_ld_ncode_q;
  reg [BZ_NUSR-1:0] comb_ld_mask_q;
  reg [COMB_GBUF_W-1:0] comb_ld_gbuf_q;
  reg comb_ld_erased_q;
  reg [COMB_GBUF_W-1:0] comb_gbuf_ptr_q;
  reg [BZ_NGBUF-1:0] comb_gbuf_busy_q;
  reg [COMB_PEND_W-1:0] comb_norm_pend_q;

  // Ingress cursor
  reg [1:0] comb_in_state_q;
  reg [BZ_TAG_W-1:0] comb_in_tag_q;
  reg [BZ_BLK_W-1:0] comb_in_blk_q;
  reg [BZ_BLK_W-1:0] comb_in_nblk_q;

  wire comb_ld_open = (comb_ld_state_q == COMB_LD_OPEN);
  wire comb_in_open = (comb_in_state_q == COMB_IN_OPEN);
  wire [1:0] comb_in_ncode = ctrl_in_desc[BZ_D_NCODE_LSB+:2];
  wire [BZ_BLK_W-1:0] comb_in_nblk = comb_in_nblk_q;
  wire comb_in_last_blk = (comb_in_blk_q == comb_in_nblk - 1'b1);

  // Queue tail and block counts, registered so that no path from the control
  // unit reaches the lane classification. A push shows a cycle later, still
  // before the loader can open the slot.
  reg [BZ_TAG_W-1:0] comb_tail_tag_q;
  reg [BZ_QDEPTH*BZ_BLK_W-1:0] comb_queue_nblk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_tail_tag_q   <= {BZ_TAG_W{1'b0}};
      comb_queue_nblk_q <= {(BZ_QDEPTH * BZ_BLK_W) {1'b0}};
    end else begin
      comb_tail_tag_q   <= ctrl_tail_tag;
      comb_queue_nblk_q <= ctrl_queue_nblk;
    end
  end

  // Lanes
  reg [BZ_NRU-1:0] comb_lane_pop;
  reg [BZ_NRU-1:0] comb_lane_drop;
  wire [BZ_NRU-1:0] comb_lane_g_hit;
  wire [BZ_NRU-1:0] comb_lane_g_past;
  wire [BZ_NRU-1:0] comb_lane_z_hit;
  wire [BZ_NRU-1:0] comb_lane_z_past;
  wire [BZ_NRU-1:0] comb_lane_head;
  wire [BZ_NRU-1:0] comb_lane_pay_valid;
  wire [BZ_NRU*BZ_RU_W-1:0] comb_lane_data;
  wire [BZ_NRU-1:0] comb_lane_last;
  wire [BZ_NRU-1:0] comb_lane_bad;
  wire [BZ_NRU-1:0] comb_lane_discarding;

  generate
    for (gr = 0; gr < BZ_NRU; gr = gr + 1) begin : g_lane
      bz_comb_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .s_tvalid(s_ru_tvalid[gr]),
          .s_tready(s_ru_tready[gr]),
          .s_tdata(s_ru_tdata[gr*BZ_RU_W+:BZ_RU_W]),
          .s_tlast(s_ru_tlast[gr]),
          .lane_ld_open(comb_ld_open),
          .lane_ld_tag(comb_ld_tag_q),
          .lane_in_open(comb_in_open),
          .lane_in_tag(comb_in_tag_q),
          .lane_in_blk(comb_in_blk_q),
          .lane_tail_tag(comb_tail_tag_q),
          .lane_queue_nblk(comb_queue_nblk_q),
          .lane_pop(comb_lane_pop[gr]),
          .lane_drop(comb_lane_drop[gr]),
          .lane_g_hit(comb_lane_g_hit[gr]),
          .lane_g_past(comb_lane_g_past[gr]),
          .lane_z_hit(comb_lane_z_hit[gr]),
          .lane_z_past(comb_lane_z_past[gr]),
          .lane_head(comb_lane_head[gr]),
          .lane_pay_valid(comb_lane_pay_valid[gr]),
          .lane_data(comb_lane_data[gr*BZ_RU_W+:BZ_RU_W]),
          .lane_last(comb_lane_last[gr]),
          .lane_bad(comb_lane_bad[gr]),
          .lane_discarding(comb_lane_discarding[gr])
      );
    end
  endgenerate

  // Alignment state
  reg [1:0] comb_al_state_q;
  reg comb_al_kind_z_q;
  reg [BZ_CNT_W-1:0] comb_al_timer_q;
  reg comb_timeout_q;
  reg [COMB_AGE_W-1:0] comb_age_q;
  reg comb_aged_q;
  reg comb_go_q;
  reg comb_all_hit_q;
  reg [BZ_NRU-1:0] comb_absent_q;
  reg [COMB_J_W-1:0] comb_j_q;
  reg [COMB_K_W-1:0] comb_k_q;
  reg [BZ_NRU*BZ_CNT_W-1:0] comb_gap_q;
  reg comb_data_q;
  reg comb_buf_held_q;
  reg [COMB_ZBUF_W-1:0] comb_zbuf_q;
  reg comb_spare_valid_q;
  reg [COMB_ZBUF_W-1:0] comb_spare_idx_q;
  wire comb_ctxq_in_ready;

  wire comb_al_wait = (comb_al_state_q == COMB_AL_WAIT);
  wire comb_al_pay = (comb_al_state_q == COMB_AL_PAY);

  // We open frames in queue order, the ingress slot's z frames first and the
  // loader slot's G frame once the ingress has caught up with it. An early
  // header from a unit that skipped ahead must not open a frame, or the units
  // still on time would be counted late for it.
  //
  // The next frame is awaited once a unit has reached or passed it, or once
  // exactly one unit is not absent, since that unit alone can then be late.
  // With all four absent no unit can be late yet, so the frame waits for a
  // header.
  wire [BZ_NRU-1:0] comb_present = ~comb_absent_q;
  wire comb_all_absent = &comb_absent_q;
  wire comb_any_head = |comb_lane_head;
  wire comb_one_present = (comb_present != {BZ_NRU{1'b0}}) &&
      ((comb_present & (comb_present - 1'b1)) == {BZ_NRU{1'b0}});
  wire comb_g_next = !comb_in_open && comb_ld_open && (comb_ld_tag_q == comb_in_tag_q);
  wire comb_z_cand = comb_in_open && ((|(comb_lane_z_hit | comb_lane_z_past)) || comb_one_present);
  wire comb_g_cand = comb_g_next && ((|(comb_lane_g_hit | comb_lane_g_past)) || comb_one_present);
  wire [BZ_NRU-1:0] comb_hit = comb_al_kind_z_q ? comb_lane_z_hit : comb_lane_g_hit;
  wire [BZ_NRU-1:0] comb_past = comb_al_kind_z_q ? comb_lane_z_past : comb_lane_g_past;
  wire comb_all_hit = &comb_hit;

  // Timer start. A unit that shows the frame starts it at once. A unit ahead,
  // or exactly one unit not absent, starts it only while no lane is
  // discarding, because a unit may still be draining a frame that a late unit
  // skipped, and in any case once a whole G frame's time has passed. Once
  // started the timer runs until the frame starts or is erased, so a unit
  // that stays silent cannot hold the others back.
  reg [COMB_AGE_W-1:0] comb_age_max;

  always @(*) begin
    case (comb_al_kind_z_q ? comb_in_ncode : comb_ld_ncode_q)
      BZ_N64:  comb_age_max = COMB_AGE_N64;
      BZ_N128: comb_age_max = COMB_AGE_N128;
      default: comb_age_max = COMB_AGE_N256;
    endcase
  end

  wire comb_any_past = |comb_past;
  wire comb_discarding = |comb_lane_discarding;
  wire comb_timer_go = comb_go_q || (comb_al_timer_q != {BZ_CNT_W{1'b0}}) || (|comb_hit) ||
      ((comb_any_past || comb_one_present) && !comb_discarding) || comb_aged_q;

  // The same start, seen in the idle cycle that opens the wait
  wire comb_idle_go = comb_z_cand ?
      ((|comb_lane_z_hit) || (((|comb_lane_z_past) || comb_one_present) && !comb_discarding)) :
      ((|comb_lane_g_hit) || (((|comb_lane_g_past) || comb_one_present) && !comb_discarding));

  // A lane that shows a later frame will never send this one, and an absent
  // lane is not waited for, so once every lane is one of these or shows the
  // frame, the frame is late without waiting for the timer.
  wire comb_settled = &(comb_hit | comb_past | comb_absent_q);
  wire comb_timeout = comb_timeout_q;
  wire comb_zb_ok = ctrl_in_erased || comb_spare_valid_q || seq_zb_free;
  wire comb_res_ok = !comb_al_kind_z_q || (comb_ctxq_in_ready && comb_zb_ok);
  wire comb_start = comb_al_wait && comb_all_hit && comb_all_hit_q && comb_res_ok;
  wire comb_start_err = comb_start && (|comb_lane_last);
  wire comb_expire = comb_al_wait && !comb_all_hit && (comb_timeout || comb_settled) &&
      (!comb_al_kind_z_q || comb_ctxq_in_ready);

  // The timer saturates. Every wait starts from idle, which clears it.
  reg [BZ_CNT_W-1:0] comb_al_timer_next;

  always @(*) begin
    if (!comb_al_wait || !comb_timer_go) begin
      comb_al_timer_next = {BZ_CNT_W{1'b0}};
    end else if (&comb_al_timer_q) begin
      comb_al_timer_next = comb_al_timer_q;
    end else begin
      comb_al_timer_next = comb_al_timer_q + 1'b1;
    end
  end

  // Payload position
  reg [COMB_K_W-1:0] comb_k_last;
  wire [1:0] comb_ncode = comb_al_kind_z_q ? comb_in_ncode : comb_ld_ncode_q;
  wire [COMB_J_W-1:0] comb_j_last = comb_al_kind_z_q ? COMB_Z_JLAST : COMB_G_JLAST;

  always @(*) begin
    case (comb_ncode)
      BZ_N64:  comb_k_last = 8'd63;
      BZ_N128: comb_k_last = 8'd127;
      default: comb_k_last = 8'd255;
    endcase
  end

  wire comb_at_last = (comb_k_q == comb_k_last) && (comb_j_q == comb_j_last);
  wire comb_beat = comb_al_pay && (&comb_lane_pay_valid);
  wire comb_frame_end = comb_beat && (comb_at_last || (|comb_lane_last));
  wire [BZ_NRU-1:0] comb_len_err = {BZ_NRU{comb_frame_end}} &
      (comb_lane_last ^ {BZ_NRU{comb_at_last}});

  // Payload gaps, compared on their next value like the timer
  reg [BZ_NRU*BZ_CNT_W-1:0] comb_gap_next;
  reg [BZ_NRU-1:0] comb_gap_over_next;
  reg [BZ_NRU-1:0] comb_gap_over_q;
  reg [BZ_NRU-1:0] comb_gap_late;

  always @(*) begin
    for (r = 0; r < BZ_NRU; r = r + 1) begin
      if (!comb_al_pay || comb_lane_pay_valid[r]) begin
        comb_gap_next[r*BZ_CNT_W+:BZ_CNT_W] = {BZ_CNT_W{1'b0}};
      end else if (&comb_gap_q[r*BZ_CNT_W+:BZ_CNT_W]) begin
        comb_gap_next[r*BZ_CNT_W+:BZ_CNT_W] = comb_gap_q[r*BZ_CNT_W+:BZ_CNT_W];
      end else begin
        comb_gap_next[r*BZ_CNT_W+:BZ_CNT_W] = comb_gap_q[r*BZ_CNT_W+:BZ_CNT_W] + 1'b1;
      end
      comb_gap_over_next[r] = comb_start ? (ctrl_late_timeout == {BZ_CNT_W{1'b0}}) :
          (comb_gap_next[r*BZ_CNT_W+:BZ_CNT_W] >= ctrl_late_timeout);
      comb_gap_late[r] = comb_al_pay && !comb_lane_pay_valid[r] && comb_gap_over_q[r];
    end
  end

  wire comb_pay_late = |comb_gap_late;

  // Frame outcome
  wire comb_close = comb_expire || comb_start_err || comb_frame_end || comb_pay_late;
  wire comb_close_erase = comb_expire || comb_start_err || (|comb_len_err) || comb_pay_late;
  wire comb_close_z = comb_close && comb_al_kind_z_q;
  wire comb_close_g = comb_close && !comb_al_kind_z_q;
  wire comb_claim_z = comb_start && !comb_start_err && comb_al_kind_z_q && !ctrl_in_erased;

  always @(*) begin
    for (r = 0; r < BZ_NRU; r = r + 1) begin
      comb_lane_pop[r] = comb_start || comb_beat;
      comb_lane_drop[r] = (comb_expire && comb_hit[r]) || (comb_start_err && !comb_lane_last[r]) ||
          (comb_frame_end && !comb_lane_last[r]) || comb_pay_late;
    end
  end

  // Alignment state machine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_al_state_q <= COMB_AL_IDLE;
      comb_al_kind_z_q <= 1'b0;
      comb_al_timer_q <= {BZ_CNT_W{1'b0}};
      comb_timeout_q <= 1'b0;
      comb_age_q <= {COMB_AGE_W{1'b0}};
      comb_aged_q <= 1'b0;
      comb_go_q <= 1'b0;
      comb_all_hit_q <= 1'b0;
      comb_absent_q <= {BZ_NRU{1'b0}};
      comb_j_q <= {COMB_J_W{1'b0}};
      comb_k_q <= {COMB_K_W{1'b0}};
      comb_gap_q <= {(BZ_NRU * BZ_CNT_W) {1'b0}};
      comb_gap_over_q <= {BZ_NRU{1'b0}};
      comb_data_q <= 1'b0;
      comb_buf_held_q <= 1'b0;
      comb_zbuf_q <= {COMB_ZBUF_W{1'b0}};
      comb_spare_valid_q <= 1'b0;
      comb_spare_idx_q <= {COMB_ZBUF_W{1'b0}};
      comb_ev_late <= {BZ_NRU{1'b0}};
      comb_ev_frame <= {BZ_NRU{1'b0}};
      comb_zb_take <= 1'b0;
    end else begin
      comb_all_hit_q <= comb_al_wait && comb_all_hit;
      comb_ev_late <= ({BZ_NRU{comb_expire}} & ~comb_hit) | comb_gap_late;
      comb_ev_frame <= ({BZ_NRU{comb_start}} & comb_lane_last) | comb_len_err | comb_lane_bad;

      // A missed header marks a unit absent, and any header of its own clears
      // it. With all four absent the first header clears every mark, because
      // after a common outage the units return with ordinary skew and must be
      // timed by LATE_TIMEOUT, not taken late as soon as the first one shows.
      if (comb_all_absent && comb_any_head) begin
        comb_absent_q <= {BZ_NRU{1'b0}};
      end else begin
        comb_absent_q <= (comb_absent_q | ({BZ_NRU{comb_expire}} & ~comb_hit)) & ~comb_lane_head;
      end

      // The comparison is made on the timer's next value, so the expiry
      // logic starts from a flop. A new LATE_TIMEOUT acts one cycle late.
      comb_timeout_q <= (comb_al_timer_next >= ctrl_late_timeout);

      // Cycles since a later frame first showed during this wait
      if (!comb_al_wait) begin
        comb_age_q  <= {COMB_AGE_W{1'b0}};
        comb_aged_q <= 1'b0;
      end else if (comb_any_past || comb_one_present || (comb_age_q != {COMB_AGE_W{1'b0}})) begin
        if (!comb_aged_q) begin
          comb_age_q <= comb_age_q + 1'b1;
        end
        comb_aged_q <= comb_aged_q || (comb_age_q == comb_age_max);
      end
      comb_gap_over_q <= comb_gap_over_next;

      case (comb_al_state_q)
        COMB_AL_IDLE: begin
          comb_al_timer_q <= {BZ_CNT_W{1'b0}};
          comb_go_q <= comb_idle_go;
          if (comb_z_cand) begin
            comb_al_kind_z_q <= 1'b1;
            comb_al_state_q  <= COMB_AL_WAIT;
          end else if (comb_g_cand) begin
            comb_al_kind_z_q <= 1'b0;
            comb_al_state_q  <= COMB_AL_WAIT;
          end
        end
        COMB_AL_WAIT: begin
          comb_al_timer_q <= comb_al_timer_next;
          if (comb_expire || comb_start_err) begin
            comb_al_state_q <= COMB_AL_IDLE;
          end else if (comb_start) begin
            comb_al_state_q <= COMB_AL_PAY;
          end
        end
        default: begin
          if (comb_close) begin
            comb_al_state_q <= COMB_AL_IDLE;
          end
        end
      endcase

      if (comb_start) begin
        comb_j_q <= {COMB_J_W{1'b0}};
        comb_k_q <= {COMB_K_W{1'b0}};
        comb_gap_q <= {(BZ_NRU * BZ_CNT_W) {1'b0}};
        comb_data_q <= !comb_al_kind_z_q || !ctrl_in_erased;
      end else if (comb_beat) begin
        if (comb_j_q == comb_j_last) begin
          comb_j_q <= {COMB_J_W{1'b0}};
          comb_k_q <= comb_k_q + 1'b1;
        end else begin
          comb_j_q <= comb_j_q + 1'b1;
        end
      end

      if (comb_al_pay) begin
        comb_gap_q <= comb_gap_next;
      end

      // The take leaves a cycle after the claim. The sequencer holds its offer
      // until the take arrives, and no claim follows within that cycle.
      comb_zb_take <= comb_claim_z && !comb_spare_valid_q;

      // A block erased after it took its z buffer keeps the buffer for the next one
      if (comb_claim_z) begin
        comb_buf_held_q <= 1'b1;
        comb_zbuf_q <= comb_spare_valid_q ? comb_spare_idx_q : seq_zb_idx;
        comb_spare_valid_q <= 1'b0;
      end else if (comb_close_z) begin
        comb_buf_held_q <= 1'b0;
        if (comb_buf_held_q && comb_close_erase) begin
          comb_spare_valid_q <= 1'b1;
          comb_spare_idx_q   <= comb_zbuf_q;
        end
      end
    end
  end

  // The pointer never reaches 3, which reads as busy
  reg comb_gbuf_ptr_busy;

  always @(*) begin
    case (comb_gbuf_ptr_q)
      2'd0: comb_gbuf_ptr_busy = comb_gbuf_busy_q[0];
      2'd1: comb_gbuf_ptr_busy = comb_gbuf_busy_q[1];
      2'd2: comb_gbuf_ptr_busy = comb_gbuf_busy_q[2];
      default: comb_gbuf_ptr_busy = 1'b1;
    endcase
  end

  // Loader: claims the next G buffer for the slot at the loader cursor and
  // reports it once the last subcarrier has left the normalize path
  wire comb_ld_claim = (comb_ld_state_q == COMB_LD_IDLE) && ctrl_ld_valid && !comb_ld_done &&
      !comb_gbuf_ptr_busy;
  wire comb_g_busy;
  wire comb_ld_finish = (comb_ld_state_q == COMB_LD_DRAIN) && !comb_g_busy &&
      (comb_norm_pend_q == {COMB_PEND_W{1'b0}});

  assign comb_ld_plane = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_ld_state_q <= COMB_LD_IDLE;
      comb_ld_tag_q <= {BZ_TAG_W{1'b0}};
      comb_ld_ncode_q <= BZ_N64;
      comb_ld_mask_q <= {BZ_NUSR{1'b0}};
      comb_ld_gbuf_q <= {COMB_GBUF_W{1'b0}};
      comb_ld_erased_q <= 1'b0;
      comb_gbuf_ptr_q <= {COMB_GBUF_W{1'b0}};
      comb_ld_done <= 1'b0;
      comb_ld_erased <= 1'b0;
      comb_ld_gbuf <= {COMB_GBUF_W{1'b0}};
    end else begin
      comb_ld_done <= comb_ld_finish;
      case (comb_ld_state_q)
        COMB_LD_IDLE: begin
          if (comb_ld_claim) begin
            comb_ld_state_q  <= COMB_LD_OPEN;
            comb_ld_ncode_q  <= ctrl_ld_desc[BZ_D_NCODE_LSB+:2];
            comb_ld_mask_q   <= ctrl_ld_desc[BZ_D_MASK_LSB+:BZ_NUSR];
            comb_ld_gbuf_q   <= comb_gbuf_ptr_q;
            comb_ld_erased_q <= 1'b0;
          end
        end
        COMB_LD_OPEN: begin
          if (comb_close_g) begin
            comb_ld_state_q  <= COMB_LD_DRAIN;
            comb_ld_erased_q <= comb_close_erase;
          end
        end
        default: begin
          if (comb_ld_finish) begin
            comb_ld_state_q <= COMB_LD_IDLE;
            comb_ld_tag_q <= comb_ld_tag_q + 1'b1;
            comb_ld_erased <= comb_ld_erased_q;
            comb_ld_gbuf <= comb_ld_gbuf_q;
            comb_gbuf_ptr_q <= (comb_gbuf_ptr_q == COMB_GBUF_LAST) ? {COMB_GBUF_W{1'b0}} :
                comb_gbuf_ptr_q + 1'b1;
          end
        end
      endcase
    end
  end

  // G buffer ownership: set by the claim, cleared by the solver's release
  wire [BZ_NGBUF-1:0] comb_gbuf_set = {BZ_NGBUF{comb_ld_claim}} &
      ({{(BZ_NGBUF - 1) {1'b0}}, 1'b1} << comb_gbuf_ptr_q);
  wire [BZ_NGBUF-1:0] comb_gbuf_clr = {BZ_NGBUF{seq_gbuf_release}} &
      ({{(BZ_NGBUF - 1) {1'b0}}, 1'b1} << seq_gbuf_release_idx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_gbuf_busy_q <= {BZ_NGBUF{1'b0}};
      comb_norm_pend_q <= {COMB_PEND_W{1'b0}};
    end else begin
      comb_gbuf_busy_q <= (comb_gbuf_busy_q & ~comb_gbuf_clr) | comb_gbuf_set;
      if (comb_norm_valid && !chan_norm_wr_valid) begin
        comb_norm_pend_q <= comb_norm_pend_q + 1'b1;
      end else if (chan_norm_wr_valid && !comb_norm_valid) begin
        comb_norm_pend_q <= comb_norm_pend_q - 1'b1;
      end
    end
  end

  // Ingress: walks the blocks of the slot at the ingress cursor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_in_state_q <= COMB_IN_SLOT;
      comb_in_tag_q   <= {BZ_TAG_W{1'b0}};
      comb_in_blk_q   <= {BZ_BLK_W{1'b0}};
      comb_in_nblk_q  <= {BZ_BLK_W{1'b0}};
    end else begin
      case (comb_in_state_q)
        COMB_IN_SLOT: begin
          // The block count is taken from flops, the descriptor holds still
          // until the slot's done pulse
          if (ctrl_in_valid && !comb_in_done) begin
            comb_in_state_q <= COMB_IN_OPEN;
            comb_in_nblk_q  <= ctrl_in_desc[BZ_D_NBLK_LSB+:BZ_BLK_W];
          end
        end
        COMB_IN_OPEN: begin
          if (comb_close_z) begin
            if (comb_in_last_blk) begin
              comb_in_state_q <= COMB_IN_CLOSE;
              comb_in_tag_q   <= comb_in_tag_q + 1'b1;
              comb_in_blk_q   <= {BZ_BLK_W{1'b0}};
            end else begin
              comb_in_blk_q <= comb_in_blk_q + 1'b1;
            end
          end
        end
        default: begin
          if (comb_in_done) begin
            comb_in_state_q <= COMB_IN_SLOT;
          end
        end
      endcase
    end
  end

  // Datapath
  wire comb_dp_end;

  bz_comb_dp u_dp (
      .clk(clk),
      .rst_n(rst_n),
      .dp_in_valid(comb_beat && comb_data_q),
      .dp_in_end(comb_close_z),
      .dp_in_kind_z(comb_al_kind_z_q),
      .dp_in_j(comb_j_q),
      .dp_in_k(comb_k_q),
      .dp_in_zbuf(comb_zbuf_q),
      .dp_in_gbuf(ctrl_in_gbuf),
      .dp_in_data(comb_lane_data),
      .dp_out_end(comb_dp_end),
      .dp_g_busy(comb_g_busy),
      .dp_norm_valid(comb_norm_valid),
      .dp_norm_k(comb_norm_k),
      .dp_norm_gd(comb_norm_gd),
      .dp_norm_go(comb_norm_go),
      .comb_gexp_rd_en(comb_gexp_rd_en),
      .comb_gexp_rd_buf(comb_gexp_rd_buf),
      .comb_gexp_rd_addr(comb_gexp_rd_addr),
      .chan_gexp_rd_data(chan_gexp_rd_data),
      .comb_z_wr_en(comb_z_wr_en),
      .comb_z_wr_buf(comb_z_wr_buf),
      .comb_z_wr_addr(comb_z_wr_addr),
      .comb_z_wr_data(comb_z_wr_data)
  );

  assign comb_norm_mask = comb_ld_mask_q;
  assign comb_norm_gbuf = comb_ld_gbuf_q;

  // Block contexts in stream order
  reg [BZ_BCTX_W-1:0] comb_ctx_new;
  wire comb_ctxq_out_valid;
  wire [COMB_CTXQ_W-1:0] comb_ctxq_out_data;
  wire comb_hov_load;

  // verilator lint_off UNUSEDSIGNAL
  // The handover register pops the queue on valid alone
  wire [COMB_CTXQ_AW:0] comb_ctxq_level;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    comb_ctx_new = {BZ_BCTX_W{1'b0}};
    comb_ctx_new[BZ_C_DESC_LSB+:BZ_DESC_W] = ctrl_in_desc;
    comb_ctx_new[BZ_C_BLK_LSB+:BZ_BLK_W] = comb_in_blk_q;
    comb_ctx_new[BZ_C_LAST_BIT] = comb_in_last_blk;
    comb_ctx_new[BZ_C_ERASE_BIT] = ctrl_in_erased || comb_close_erase;
    comb_ctx_new[BZ_C_PLANE_BIT] = ctrl_in_plane;
    comb_ctx_new[BZ_C_GBUF_LSB+:COMB_GBUF_W] = ctrl_in_gbuf;
  end

  bz_fifo #(
      .WIDTH (COMB_CTXQ_W),
      .DEPTH (COMB_CTXQ_DEPTH),
      .ADDR_W(COMB_CTXQ_AW)
  ) u_ctx_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(comb_close_z),
      .fifo_in_ready(comb_ctxq_in_ready),
      .fifo_in_data({comb_zbuf_q, comb_ctx_new}),
      .fifo_out_valid(comb_ctxq_out_valid),
      .fifo_out_ready(comb_hov_load),
      .fifo_out_data(comb_ctxq_out_data),
      .fifo_level(comb_ctxq_level)
  );

  // Handover: a context leaves once its end marker has passed the z write.
  // Ready is taken from a flop. Only a handover takes the sequencer's ready
  // away, and the register empties for a cycle after every handover, so the
  // ready seen a cycle late is never stale.
  reg [COMB_CTXQ_AW:0] comb_ends_q;
  reg comb_hov_valid_q;
  reg [COMB_CTXQ_W-1:0] comb_hov_q;
  reg comb_blk_ready_q;

  assign comb_hov_load = !comb_hov_valid_q && comb_ctxq_out_valid &&
      (comb_ends_q != {(COMB_CTXQ_AW + 1) {1'b0}});
  assign comb_blk_valid = comb_hov_valid_q && comb_blk_ready_q;
  assign comb_blk_ctx = comb_hov_q[BZ_BCTX_W-1:0];
  assign comb_blk_zbuf = comb_hov_q[COMB_CTXQ_W-1-:COMB_ZBUF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_ends_q <= {(COMB_CTXQ_AW + 1) {1'b0}};
      comb_hov_valid_q <= 1'b0;
      comb_blk_ready_q <= 1'b0;
      comb_in_done <= 1'b0;
    end else begin
      comb_blk_ready_q <= seq_blk_ready;

      if (comb_dp_end && !comb_hov_load) begin
        comb_ends_q <= comb_ends_q + 1'b1;
      end else if (comb_hov_load && !comb_dp_end) begin
        comb_ends_q <= comb_ends_q - 1'b1;
      end

      if (comb_hov_load) begin
        comb_hov_valid_q <= 1'b1;
      end else if (comb_blk_valid) begin
        comb_hov_valid_q <= 1'b0;
      end

      comb_in_done <= comb_blk_valid && comb_hov_q[BZ_C_LAST_BIT];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_hov_q <= {COMB_CTXQ_W{1'b0}};
    end else if (comb_hov_load) begin
      comb_hov_q <= comb_ctxq_out_data;
    end
  end

endmodule
