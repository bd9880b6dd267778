// Antenna ingress and matched filter of the central build.
// The framer checks each packet's slot tag and block index against the
// ingress cursor, realigns by emitting skipped blocks as erased, claims a z
// buffer for every block that carries data and feeds its beats to the
// datapath. Block contexts wait in a small queue until the block's last z is
// written and are then handed to the sequencer in order. The slot's last one
// also releases the H^H plane and advances the ingress cursor.
module bz_mf (
    clk,
    rst_n,
    s_ant_tvalid,
    s_ant_tready,
    s_ant_tdata,
    s_ant_tuser,
    s_ant_tlast,
    ctrl_in_valid,
    ctrl_in_desc,
    ctrl_in_erased,
    ctrl_in_plane,
    ctrl_in_gbuf,
    mf_in_done,
    mf_ev_ant_err,
    mf_h_rd_en,
    mf_h_rd_plane,
    mf_h_rd_addr,
    chan_h_rd_data,
    mf_gexp_rd_en,
    mf_gexp_rd_buf,
    mf_gexp_rd_addr,
    chan_gexp_rd_data,
    mf_plane_release,
    mf_plane_release_idx,
    seq_zb_free,
    seq_zb_idx,
    mf_zb_take,
    mf_z_wr_en,
    mf_z_wr_buf,
    mf_z_wr_addr,
    mf_z_wr_data,
    seq_blk_ready,
    mf_blk_valid,
    mf_blk_ctx,
    mf_blk_zbuf
);

  `include "bz_defs.vh"
  `include "bz_mf.vh"

  input wire clk;
  input wire rst_n;
  input wire s_ant_tvalid;
  output wire s_ant_tready;
  input wire [BZ_AXIS_W-1:0] s_ant_tdata;
  input wire [BZ_ANT_TUSER_W-1:0] s_ant_tuser;
  input wire s_ant_tlast;
  input wire ctrl_in_valid;
  input wire [BZ_DESC_W-1:0] ctrl_in_desc;
  input wire ctrl_in_erased;
  input wire ctrl_in_plane;
  input wire [MF_GBUF_W-1:0] ctrl_in_gbuf;
  output reg mf_in_done;
  output reg mf_ev_ant_err;
  output wire mf_h_rd_en;
  output wire mf_h_rd_plane;
  output wire [BZ_H_ADDR_W-1:0] mf_h_rd_addr;
  input wire [BZ_NUSR*BZ_H_WORD_W-1:0] chan_h_rd_data;
  output wire mf_gexp_rd_en;
  output wire [MF_GBUF_W-1:0] mf_gexp_rd_buf;
  output wire [MF_K_W-1:0] mf_gexp_rd_addr;
  input wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;
  output reg mf_plane_release;
  output reg mf_plane_release_idx;
  input wire seq_zb_free;
  input wire [MF_ZBUF_W-1:0] seq_zb_idx;
  output reg mf_zb_take;
  output wire mf_z_wr_en;
  output wire [MF_ZBUF_W-1:0] mf_z_wr_buf;
  output wire [MF_K_W-1:0] mf_z_wr_addr;
  output wire [BZ_Z_W-1:0] mf_z_wr_data;
  input wire seq_blk_ready;
  output wire mf_blk_valid;
  output wire [BZ_BCTX_W-1:0] mf_blk_ctx;
  output wire [MF_ZBUF_W-1:0] mf_blk_zbuf;

  // Ingress buffer. It lets the next slot's first beats in while the
  // cursor turns over, so back-to-back slots see no backpressure. The beat is
  // stored in two halves that move together, which keeps each flop array
  // under the size that synthesis would want as a RAM macro.
  wire mf_fifo_in_ready;
  wire mf_fifo_out_valid;
  wire [MF_BEAT_W-1:0] mf_fifo_out_data;
  reg mf_pop;
  reg mf_pkt_q;
  reg mf_spare_valid_q;
  reg [MF_ZBUF_W-1:0] mf_spare_idx_q;

  // verilator lint_off UNUSEDSIGNAL
  // The upper half follows the lower one, whose flags serve both
  wire mf_fifo_hi_ready;
  wire mf_fifo_hi_valid;
  wire [MF_FIFO_AW:0] mf_fifo_hi_level;
  // Ready and valid tell all the framer needs of the buffer
  wire [MF_FIFO_AW:0] mf_fifo_level;
  // verilator lint_on UNUSEDSIGNAL

  // Ready opens one edge after the reset release, from a flop so that no path
  // runs from rst_n to the port. A first beat also needs a loaded slot at the
  // cursor and a z buffer, and no beat is taken while the framer waits for the
  // next slot's descriptor. We take every term from a flop to keep the input
  // ports off this output. The slot term drops in the cycle after mf_in_done,
  // when the cursor moves. The offer term counts only an unclaimed offer, which
  // the sequencer holds. The wait lags by a cycle, so its first cycle can still
  // let in a beat of a started packet.
  reg mf_live_q;
  reg [1:0] mf_state_q;
  reg mf_in_valid_q;
  reg mf_offer_q;
  reg mf_wait_q;
  reg mf_claim;
  wire mf_push = s_ant_tvalid && s_ant_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_live_q <= 1'b0;
      mf_in_valid_q <= 1'b0;
      mf_offer_q <= 1'b0;
      mf_wait_q <= 1'b1;
    end else begin
      mf_live_q <= 1'b1;
      mf_in_valid_q <= ctrl_in_valid && !mf_in_done;
      mf_offer_q <= seq_zb_free && !mf_zb_take && !mf_claim;
      mf_wait_q <= (mf_state_q == MF_ST_SLOT) && !ctrl_in_valid;
    end
  end

  assign s_ant_tready = mf_live_q && mf_fifo_in_ready && !mf_wait_q &&
      (mf_pkt_q || (mf_in_valid_q && (mf_offer_q || mf_spare_valid_q)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_pkt_q <= 1'b0;
    end else if (mf_push) begin
      mf_pkt_q <= !s_ant_tlast;
    end
  end

  bz_fifo #(
      .WIDTH (MF_BEAT_W - MF_FIFO_HI_W),
      .DEPTH (MF_FIFO_DEPTH),
      .ADDR_W(MF_FIFO_AW)
  ) u_in_fifo_lo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(mf_push),
      .fifo_in_ready(mf_fifo_in_ready),
      .fifo_in_data({s_ant_tlast, s_ant_tuser, s_ant_tdata[MF_FIFO_LO_DATA_W-1:0]}),
      .fifo_out_valid(mf_fifo_out_valid),
      .fifo_out_ready(mf_pop),
      .fifo_out_data({
        mf_fifo_out_data[MF_BEAT_W-1:BZ_AXIS_W], mf_fifo_out_data[MF_FIFO_LO_DATA_W-1:0]
      }),
      .fifo_level(mf_fifo_level)
  );

  bz_fifo #(
      .WIDTH (MF_FIFO_HI_W),
      .DEPTH (MF_FIFO_DEPTH),
      .ADDR_W(MF_FIFO_AW)
  ) u_in_fifo_hi (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(mf_push),
      .fifo_in_ready(mf_fifo_hi_ready),
      .fifo_in_data(s_ant_tdata[BZ_AXIS_W-1:MF_FIFO_LO_DATA_W]),
      .fifo_out_valid(mf_fifo_hi_valid),
      .fifo_out_ready(mf_pop),
      .fifo_out_data(mf_fifo_out_data[BZ_AXIS_W-1:MF_FIFO_LO_DATA_W]),
      .fifo_level(mf_fifo_hi_level)
  );

  wire mf_hd_last = mf_fifo_out_data[MF_BEAT_W-1];
  wire [BZ_TAG_W-1:0] mf_hd_tag = mf_fifo_out_data[BZ_AXIS_W+BZ_BLK_W+:BZ_TAG_W];
  wire [BZ_BLK_W-1:0] mf_hd_blk = mf_fifo_out_data[BZ_AXIS_W+:BZ_BLK_W];

  // Slot at the cursor
  wire [BZ_TAG_W-1:0] mf_cur_tag = ctrl_in_desc[BZ_D_TAG_LSB+:BZ_TAG_W];
  wire [1:0] mf_cur_ncode = ctrl_in_desc[BZ_D_NCODE_LSB+:2];
  wire [BZ_BLK_W-1:0] mf_cur_nblk = ctrl_in_desc[BZ_D_NBLK_LSB+:BZ_BLK_W];

  reg mf_discard_q;
  reg mf_ahead_seen_q;
  reg [BZ_BLK_W-1:0] mf_blk_q;
  reg [MF_CNT_W-1:0] mf_cnt_q;
  reg mf_blk_data_q;
  reg [MF_ZBUF_W-1:0] mf_blk_zbuf_q;
  wire mf_ctxq_in_ready;

  // Head beat's tag against the cursor's, ahead by 1 to 7 and otherwise behind
  wire [BZ_TAG_W-1:0] mf_tag_diff = mf_hd_tag - mf_cur_tag;
  wire mf_tag_equal = (mf_tag_diff == {BZ_TAG_W{1'b0}});
  wire mf_tag_ahead = !mf_tag_equal && !mf_tag_diff[BZ_TAG_W-1];
  wire mf_hit = mf_tag_equal && (mf_hd_blk == mf_blk_q);
  wire mf_ahead = mf_tag_ahead ||
      (mf_tag_equal && (mf_hd_blk > mf_blk_q) && (mf_hd_blk < mf_cur_nblk));
  wire mf_last_blk = (mf_blk_q == mf_cur_nblk - 1'b1);
  wire mf_zb_ok = ctrl_in_erased || mf_spare_valid_q || mf_offer_q;
  wire [MF_ZBUF_W-1:0] mf_new_zbuf = mf_spare_valid_q ? mf_spare_idx_q : seq_zb_idx;

  reg [MF_CNT_W-1:0] mf_cnt_last;

  always @(*) begin
    case (mf_cur_ncode)
      BZ_N64:  mf_cnt_last = MF_LAST_N64[MF_CNT_W-1:0];
      BZ_N128: mf_cnt_last = MF_LAST_N128[MF_CNT_W-1:0];
      default: mf_cnt_last = MF_LAST_N256[MF_CNT_W-1:0];
    endcase
  end

  wire mf_at_last = (mf_cnt_q == mf_cnt_last);

  // Framer
  reg [1:0] mf_state_d;
  reg mf_start;
  reg mf_inject;
  reg mf_blk_end;
  reg mf_end_erase;
  reg mf_err;
  reg mf_discard_set;
  reg mf_spare_set;

  always @(*) begin
    mf_state_d = mf_state_q;
    mf_pop = 1'b0;
    mf_start = 1'b0;
    mf_inject = 1'b0;
    mf_blk_end = 1'b0;
    mf_end_erase = 1'b0;
    mf_err = 1'b0;
    mf_discard_set = 1'b0;
    mf_spare_set = 1'b0;
    mf_claim = 1'b0;
    case (mf_state_q)
      MF_ST_SLOT: begin
        if (ctrl_in_valid && !mf_in_done) begin
          mf_state_d = MF_ST_FIRST;
        end
      end
      MF_ST_FIRST: begin
        if (mf_discard_q) begin
          mf_pop = mf_fifo_out_valid;
        end else if (mf_fifo_out_valid) begin
          if (mf_hit) begin
            if (mf_zb_ok && mf_ctxq_in_ready) begin
              mf_pop = 1'b1;
              if (mf_hd_last) begin
                mf_blk_end = 1'b1;
                mf_end_erase = 1'b1;
                mf_err = 1'b1;
              end else begin
                mf_start   = 1'b1;
                mf_inject  = !ctrl_in_erased;
                mf_claim   = !ctrl_in_erased && !mf_spare_valid_q;
                mf_state_d = MF_ST_BODY;
              end
            end
          end else if (mf_ahead) begin
            // Emit the expected block as erased and keep the beat
            if (mf_ctxq_in_ready) begin
              mf_blk_end = 1'b1;
              mf_end_erase = 1'b1;
              mf_err = !mf_ahead_seen_q;
            end
          end else begin
            mf_pop = 1'b1;
            mf_err = !mf_ahead_seen_q;
            mf_discard_set = !mf_hd_last;
          end
        end
      end
      MF_ST_BODY: begin
        if (mf_fifo_out_valid) begin
          mf_pop = 1'b1;
          if (mf_at_last || mf_hd_last) begin
            mf_blk_end = 1'b1;
            mf_end_erase = ctrl_in_erased || !(mf_at_last && mf_hd_last);
            mf_err = !(mf_at_last && mf_hd_last);
            mf_inject = mf_blk_data_q && mf_at_last && mf_hd_last;
            mf_discard_set = !mf_hd_last;
            mf_spare_set = mf_blk_data_q && !(mf_at_last && mf_hd_last);
          end else begin
            mf_inject = mf_blk_data_q;
          end
        end
      end
      default: begin
        if (mf_in_done) begin
          mf_state_d = MF_ST_SLOT;
        end
      end
    endcase
    if (mf_blk_end) begin
      mf_state_d = mf_last_blk ? MF_ST_CLOSE : MF_ST_FIRST;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_state_q <= MF_ST_SLOT;
      mf_discard_q <= 1'b0;
      mf_ahead_seen_q <= 1'b0;
      mf_blk_q <= {BZ_BLK_W{1'b0}};
      mf_cnt_q <= {MF_CNT_W{1'b0}};
      mf_blk_data_q <= 1'b0;
      mf_blk_zbuf_q <= {MF_ZBUF_W{1'b0}};
      mf_spare_valid_q <= 1'b0;
      mf_spare_idx_q <= {MF_ZBUF_W{1'b0}};
      mf_zb_take <= 1'b0;
      mf_ev_ant_err <= 1'b0;
    end else begin
      mf_state_q <= mf_state_d;
      mf_zb_take <= mf_claim;
      mf_ev_ant_err <= mf_err;

      if (mf_discard_set) begin
        mf_discard_q <= 1'b1;
      end else if (mf_discard_q && mf_pop && mf_hd_last) begin
        mf_discard_q <= 1'b0;
      end

      // One error per packet, also when its first beat waits through several blocks
      if (mf_state_q == MF_ST_FIRST && !mf_discard_q) begin
        if (mf_pop) begin
          mf_ahead_seen_q <= 1'b0;
        end else if (mf_fifo_out_valid && !mf_hit && mf_ahead && mf_ctxq_in_ready) begin
          mf_ahead_seen_q <= 1'b1;
        end
      end

      if (mf_state_q == MF_ST_SLOT) begin
        mf_blk_q <= {BZ_BLK_W{1'b0}};
      end else if (mf_blk_end && !mf_last_blk) begin
        mf_blk_q <= mf_blk_q + 1'b1;
      end

      if (mf_start) begin
        mf_cnt_q <= {{(MF_CNT_W - 1) {1'b0}}, 1'b1};
        mf_blk_data_q <= !ctrl_in_erased;
      end else if (mf_state_q == MF_ST_BODY && mf_pop) begin
        mf_cnt_q <= mf_cnt_q + 1'b1;
      end

      // A block erased after it took its z buffer keeps the buffer for the next one
      if (mf_start && !ctrl_in_erased) begin
        mf_blk_zbuf_q <= mf_new_zbuf;
        mf_spare_valid_q <= 1'b0;
      end else if (mf_spare_set) begin
        mf_spare_valid_q <= 1'b1;
        mf_spare_idx_q   <= mf_blk_zbuf_q;
      end
    end
  end

  // Datapath input stage
  reg mf_valid_s1;
  reg mf_end_s1;
  reg [BZ_AXIS_W-1:0] mf_y_s1;
  reg [MF_CNT_W-1:0] mf_beat_s1;
  reg mf_plane_s1;
  reg [MF_GBUF_W-1:0] mf_gbuf_s1;
  reg [MF_ZBUF_W-1:0] mf_zbuf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_valid_s1 <= 1'b0;
      mf_end_s1   <= 1'b0;
      mf_beat_s1  <= {MF_CNT_W{1'b0}};
      mf_plane_s1 <= 1'b0;
      mf_gbuf_s1  <= {MF_GBUF_W{1'b0}};
      mf_zbuf_s1  <= {MF_ZBUF_W{1'b0}};
    end else begin
      mf_valid_s1 <= mf_inject;
      mf_end_s1   <= mf_blk_end;
      if (mf_inject) begin
        mf_beat_s1 <= mf_start ? {MF_CNT_W{1'b0}} : mf_cnt_q;
        mf_plane_s1 <= ctrl_in_plane;
        mf_gbuf_s1 <= ctrl_in_gbuf;
        mf_zbuf_s1 <= mf_start ? mf_new_zbuf : mf_blk_zbuf_q;
      end
    end
  end

  always @(posedge clk) begin
    if (mf_inject) begin
      mf_y_s1 <= mf_fifo_out_data[BZ_AXIS_W-1:0];
    end
  end

  wire mf_dp_end;

  bz_mf_dp u_dp (
      .clk(clk),
      .rst_n(rst_n),
      .dp_in_valid(mf_valid_s1),
      .dp_in_end(mf_end_s1),
      .dp_in_y(mf_y_s1),
      .dp_in_k(mf_beat_s1[MF_CNT_W-1:3]),
      .dp_in_group(mf_beat_s1[2:0]),
      .dp_in_plane(mf_plane_s1),
      .dp_in_gbuf(mf_gbuf_s1),
      .dp_in_zbuf(mf_zbuf_s1),
      .dp_out_end(mf_dp_end),
      .mf_h_rd_en(mf_h_rd_en),
      .mf_h_rd_plane(mf_h_rd_plane),
      .mf_h_rd_addr(mf_h_rd_addr),
      .chan_h_rd_data(chan_h_rd_data),
      .mf_gexp_rd_en(mf_gexp_rd_en),
      .mf_gexp_rd_buf(mf_gexp_rd_buf),
      .mf_gexp_rd_addr(mf_gexp_rd_addr),
      .chan_gexp_rd_data(chan_gexp_rd_data),
      .mf_z_wr_en(mf_z_wr_en),
      .mf_z_wr_buf(mf_z_wr_buf),
      .mf_z_wr_addr(mf_z_wr_addr),
      .mf_z_wr_data(mf_z_wr_data)
  );

  // Block contexts in framing order
  reg [BZ_BCTX_W-1:0] mf_ctx_new;
  wire mf_ctxq_out_valid;
  wire [MF_CTXQ_W-1:0] mf_ctxq_out_data;
  wire mf_hov_load;

  // verilator lint_off UNUSEDSIGNAL
  // The handover register pops the queue on valid alone
  wire [MF_CTXQ_AW:0] mf_ctxq_level;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    mf_ctx_new = {BZ_BCTX_W{1'b0}};
    mf_ctx_new[BZ_C_DESC_LSB+:BZ_DESC_W] = ctrl_in_desc;
    mf_ctx_new[BZ_C_BLK_LSB+:BZ_BLK_W] = mf_blk_q;
    mf_ctx_new[BZ_C_LAST_BIT] = mf_last_blk;
    mf_ctx_new[BZ_C_ERASE_BIT] = mf_end_erase;
    mf_ctx_new[BZ_C_PLANE_BIT] = ctrl_in_plane;
    mf_ctx_new[BZ_C_GBUF_LSB+:MF_GBUF_W] = ctrl_in_gbuf;
  end

  bz_fifo #(
      .WIDTH (MF_CTXQ_W),
      .DEPTH (MF_CTXQ_DEPTH),
      .ADDR_W(MF_CTXQ_AW)
  ) u_ctx_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(mf_blk_end),
      .fifo_in_ready(mf_ctxq_in_ready),
      .fifo_in_data({mf_blk_zbuf_q, mf_ctx_new}),
      .fifo_out_valid(mf_ctxq_out_valid),
      .fifo_out_ready(mf_hov_load),
      .fifo_out_data(mf_ctxq_out_data),
      .fifo_level(mf_ctxq_level)
  );

  // Handover. A context leaves once its block's end marker has passed the
  // z write. The sequencer's ready is used from a flop, and it falls only at
  // a handover. The register empties for a cycle after every handover, so the
  // flop has seen the sequencer's update before the next one.
  reg [MF_CTXQ_AW:0] mf_ends_q;
  reg mf_hov_valid_q;
  reg [MF_CTXQ_W-1:0] mf_hov_q;
  reg mf_blk_ready_q;

  assign mf_hov_load = !mf_hov_valid_q && mf_ctxq_out_valid &&
      (mf_ends_q != {(MF_CTXQ_AW + 1) {1'b0}});
  assign mf_blk_valid = mf_hov_valid_q && mf_blk_ready_q;
  assign mf_blk_ctx = mf_hov_q[BZ_BCTX_W-1:0];
  assign mf_blk_zbuf = mf_hov_q[MF_CTXQ_W-1-:MF_ZBUF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_ends_q <= {(MF_CTXQ_AW + 1) {1'b0}};
      mf_hov_valid_q <= 1'b0;
      mf_blk_ready_q <= 1'b0;
      mf_in_done <= 1'b0;
      mf_plane_release <= 1'b0;
      mf_plane_release_idx <= 1'b0;
    end else begin
      mf_blk_ready_q <= seq_blk_ready;

      if (mf_dp_end && !mf_hov_load) begin
        mf_ends_q <= mf_ends_q + 1'b1;
      end else if (mf_hov_load && !mf_dp_end) begin
        mf_ends_q <= mf_ends_q - 1'b1;
      end

      if (mf_hov_load) begin
        mf_hov_valid_q <= 1'b1;
      end else if (mf_blk_valid) begin
        mf_hov_valid_q <= 1'b0;
      end

      mf_in_done <= mf_blk_valid && mf_hov_q[BZ_C_LAST_BIT];
      mf_plane_release <= mf_blk_valid && mf_hov_q[BZ_C_LAST_BIT];
      if (mf_blk_valid && mf_hov_q[BZ_C_LAST_BIT]) begin
        mf_plane_release_idx <= mf_hov_q[BZ_C_PLANE_BIT];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_hov_q <= {MF_CTXQ_W{1'b0}};
    end else if (mf_hov_load) begin
      mf_hov_q <= mf_ctxq_out_data;
    end
  end

endmodule
