// Channel loader, H^H planes and Gram engine of the central build.
// The loader takes one queued slot at a time. It claims the next H^H plane
// and G buffer in turn, checks the packet's tag and length, writes each beat
// into its bank word and feeds the Gram engine. The slot is reported to the
// control unit once its last G word is written, and a wrong packet erases
// only the slots it touched.
module bz_chan (
    clk,
    rst_n,
    s_chn_tvalid,
    s_chn_tready,
    s_chn_tdata,
    s_chn_tuser,
    s_chn_tlast,
    ctrl_ld_valid,
    ctrl_ld_desc,
    chan_ld_done,
    chan_ld_erased,
    chan_ld_plane,
    chan_ld_gbuf,
    chan_ev_chan_err,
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
    seq_g_rd_en,
    seq_g_rd_buf,
    seq_g_rd_addr,
    chan_g_rd_data,
    seq_gbuf_release,
    seq_gbuf_release_idx
);

  `include "bz_defs.vh"
  `include "bz_chan.vh"

  input wire clk;
  input wire rst_n;
  input wire s_chn_tvalid;
  output wire s_chn_tready;
  input wire [BZ_AXIS_W-1:0] s_chn_tdata;
  input wire [BZ_CHN_TUSER_W-1:0] s_chn_tuser;
  input wire s_chn_tlast;
  input wire ctrl_ld_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The loader needs only the tag, N and the user mask of the descriptor
  input wire [BZ_DESC_W-1:0] ctrl_ld_desc;
  // verilator lint_on UNUSEDSIGNAL
  output reg chan_ld_done;
  output reg chan_ld_erased;
  output reg chan_ld_plane;
  output reg [CHAN_GBUF_W-1:0] chan_ld_gbuf;
  output reg chan_ev_chan_err;
  input wire mf_h_rd_en;
  input wire mf_h_rd_plane;
  input wire [BZ_H_ADDR_W-1:0] mf_h_rd_addr;
  output wire [BZ_NUSR*BZ_H_WORD_W-1:0] chan_h_rd_data;
  input wire mf_gexp_rd_en;
  input wire [CHAN_GBUF_W-1:0] mf_gexp_rd_buf;
  input wire [CHAN_K_W-1:0] mf_gexp_rd_addr;
  output wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;
  input wire mf_plane_release;
  input wire mf_plane_release_idx;
  input wire seq_g_rd_en;
  input wire [CHAN_GBUF_W-1:0] seq_g_rd_buf;
  input wire [CHAN_K_W-1:0] seq_g_rd_addr;
  output wire [BZ_G_W-1:0] chan_g_rd_data;
  input wire seq_gbuf_release;
  input wire [CHAN_GBUF_W-1:0] seq_gbuf_release_idx;

  genvar gs;
  genvar gp;
  genvar gu;
  integer lane;

  // Input buffer
  // A beat is registered at the port, and the loader takes it from that edge
  // register or, after a wait, from the two FIFO entries behind it. No enable
  // of the beat's flops comes from the port.
  reg chan_pop;
  reg chan_pkt_q;
  reg [2:0] chan_state_q;
  reg chan_edge_valid_q;
  reg chan_room_q;
  reg [CHAN_FIFO_AW:0] chan_buf_count_q;
  reg [CHAN_FIFO_AW-1:0] chan_buf_wr_q;
  reg [CHAN_FIFO_AW-1:0] chan_buf_rd_q;
  wire [CHAN_BEAT_W-1:0] chan_hd_beat;

  // Ready opens one edge after the reset release, from a flop so that no path
  // runs from rst_n to the port. A first beat is taken only when a slot is
  // open, that is its descriptor, plane and G buffer are ours.
  reg chan_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_live_q <= 1'b0;
    end else begin
      chan_live_q <= 1'b1;
    end
  end

  assign s_chn_tready = chan_live_q && chan_room_q &&
      (chan_pkt_q || (chan_state_q == CHAN_LD_OPEN));

  wire chan_take = s_chn_tvalid && s_chn_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_pkt_q <= 1'b0;
    end else if (chan_take) begin
      chan_pkt_q <= !s_chn_tlast;
    end
  end

  // Head of the buffer: the oldest FIFO entry, or the edge register when the
  // FIFO is empty
  wire chan_hd_in_buf = (chan_buf_count_q != {(CHAN_FIFO_AW + 1) {1'b0}});
  wire chan_hd_valid = chan_hd_in_buf || chan_edge_valid_q;
  wire chan_buf_pop = chan_pop && chan_hd_in_buf;
  wire chan_buf_push = chan_edge_valid_q && chan_room_q && !(chan_pop && !chan_hd_in_buf);

  reg [CHAN_FIFO_AW:0] chan_buf_count_d;
  reg [CHAN_FIFO_AW-1:0] chan_buf_wr_d;
  reg [CHAN_FIFO_AW-1:0] chan_buf_rd_d;

  always @(*) begin
    chan_buf_count_d = chan_buf_count_q;
    chan_buf_wr_d = chan_buf_wr_q;
    chan_buf_rd_d = chan_buf_rd_q;
    if (chan_buf_push && !chan_buf_pop) begin
      chan_buf_count_d = chan_buf_count_q + 1'b1;
    end else if (chan_buf_pop && !chan_buf_push) begin
      chan_buf_count_d = chan_buf_count_q - 1'b1;
    end
    if (chan_buf_push) begin
      chan_buf_wr_d = (chan_buf_wr_q == CHAN_FIFO_DEPTH[CHAN_FIFO_AW-1:0] - 1'b1) ?
          {CHAN_FIFO_AW{1'b0}} : chan_buf_wr_q + 1'b1;
    end
    if (chan_buf_pop) begin
      chan_buf_rd_d = (chan_buf_rd_q == CHAN_FIFO_DEPTH[CHAN_FIFO_AW-1:0] - 1'b1) ?
          {CHAN_FIFO_AW{1'b0}} : chan_buf_rd_q + 1'b1;
    end
  end

  wire chan_room_d = (chan_buf_count_d != CHAN_FIFO_DEPTH[CHAN_FIFO_AW:0]);
  wire [CHAN_FIFO_DEPTH-1:0] chan_entry_en_d =
      {CHAN_FIFO_DEPTH{chan_room_d}} & ({{(CHAN_FIFO_DEPTH - 1) {1'b0}}, 1'b1} << chan_buf_wr_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_edge_valid_q <= 1'b0;
      chan_room_q <= 1'b1;
      chan_buf_count_q <= {(CHAN_FIFO_AW + 1) {1'b0}};
      chan_buf_wr_q <= {CHAN_FIFO_AW{1'b0}};
      chan_buf_rd_q <= {CHAN_FIFO_AW{1'b0}};
    end else begin
      // Without room the edge beat stays, and TREADY is low
      chan_edge_valid_q <= chan_take || (chan_edge_valid_q && !chan_room_q);
      chan_room_q <= chan_room_d;
      chan_buf_count_q <= chan_buf_count_d;
      chan_buf_wr_q <= chan_buf_wr_d;
      chan_buf_rd_q <= chan_buf_rd_d;
    end
  end

  // Edge register and FIFO entries, by lane
  // The edge register loads whenever the FIFO has room, because its beat then
  // leaves for the FIFO or the loader in the same cycle, and the entry at the
  // write pointer is written whenever it is free. Each lane has its own
  // enable flops, kept apart, because one net to all 261 flops of a word
  // misses the clock. The last slice holds TLAST and TUSER.
  wire [CHAN_BEAT_W-1:0] chan_in_beat = {s_chn_tlast, s_chn_tuser, s_chn_tdata};

  generate
    for (gs = 0; gs <= BZ_NGRP; gs = gs + 1) begin : g_in_slice
      localparam integer LSB = gs * BZ_LANE_W;
      localparam integer WIDTH = (gs == BZ_NGRP) ? CHAN_BEAT_W - BZ_AXIS_W : BZ_LANE_W;

      (* keep *) reg edge_load_q;
      (* keep *) reg [CHAN_FIFO_DEPTH-1:0] entry_en_q;
      reg [WIDTH-1:0] edge_q;
      reg [WIDTH-1:0] entry_q[0:CHAN_FIFO_DEPTH-1];
      integer entry;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          edge_load_q <= 1'b1;
          entry_en_q <= {{(CHAN_FIFO_DEPTH - 1) {1'b0}}, 1'b1};
        end else begin
          edge_load_q <= chan_room_d;
          entry_en_q <= chan_entry_en_d;
        end
      end

      always @(posedge clk) begin
        if (edge_load_q) begin
          edge_q <= chan_in_beat[LSB+:WIDTH];
        end
        for (entry = 0; entry < CHAN_FIFO_DEPTH; entry = entry + 1) begin
          if (entry_en_q[entry]) begin
            entry_q[entry] <= edge_q;
          end
        end
      end

      assign chan_hd_beat[LSB+:WIDTH] = chan_hd_in_buf ? entry_q[chan_buf_rd_q] : edge_q;
    end
  endgenerate

  wire chan_hd_last = chan_hd_beat[CHAN_BEAT_W-1];
  wire [BZ_TAG_W-1:0] chan_hd_tag = chan_hd_beat[BZ_AXIS_W+:BZ_TAG_W];
  wire [BZ_AXIS_W-1:0] chan_hd_data = chan_hd_beat[BZ_AXIS_W-1:0];

  // Slot claimed by the loader
  reg [BZ_TAG_W-1:0] chan_tag_q;
  reg [1:0] chan_ncode_q;
  reg [BZ_NUSR-1:0] chan_mask_q;
  reg chan_plane_q;
  reg [CHAN_GBUF_W-1:0] chan_gbuf_q;
  reg chan_erased_q;
  reg chan_ahead_seen_q;
  reg [CHAN_CNT_W-1:0] chan_cnt_q;
  reg chan_plane_ptr_q;
  reg [CHAN_GBUF_W-1:0] chan_gbuf_ptr_q;
  reg [BZ_NPLANE-1:0] chan_plane_busy_q;
  reg [BZ_NGBUF-1:0] chan_gbuf_busy_q;
  reg [CHAN_PEND_W-1:0] chan_norm_pend_q;
  reg chan_wr_q;

  wire chan_gram_busy;
  wire chan_norm_in_valid;
  wire chan_norm_wr_valid;

  // Head beat's tag against the slot's, ahead by 1 to 7 and otherwise behind
  wire [BZ_TAG_W-1:0] chan_tag_diff = chan_hd_tag - chan_tag_q;
  wire chan_tag_equal = (chan_tag_diff == {BZ_TAG_W{1'b0}});
  wire chan_tag_ahead = !chan_tag_equal && !chan_tag_diff[BZ_TAG_W-1];

  reg [CHAN_CNT_W-1:0] chan_cnt_last;

  always @(*) begin
    case (chan_ncode_q)
      BZ_N64:  chan_cnt_last = CHAN_LAST_N64[CHAN_CNT_W-1:0];
      BZ_N128: chan_cnt_last = CHAN_LAST_N128[CHAN_CNT_W-1:0];
      default: chan_cnt_last = CHAN_LAST_N256[CHAN_CNT_W-1:0];
    endcase
  end

  wire [BZ_NPLANE-1:0] chan_plane_next = {{(BZ_NPLANE - 1) {1'b0}}, 1'b1} << chan_plane_ptr_q;
  wire [BZ_NGBUF-1:0] chan_gbuf_next = {{(BZ_NGBUF - 1) {1'b0}}, 1'b1} << chan_gbuf_ptr_q;
  wire chan_claim = (chan_state_q == CHAN_LD_IDLE) && ctrl_ld_valid && !chan_ld_done &&
      !(|(chan_plane_busy_q & chan_plane_next)) && !(|(chan_gbuf_busy_q & chan_gbuf_next));
  // The last G word may be written in the cycle that ends the drain
  wire chan_norm_idle = (chan_norm_pend_q == {CHAN_PEND_W{1'b0}}) ||
      ((chan_norm_pend_q == {{(CHAN_PEND_W - 1) {1'b0}}, 1'b1}) && chan_norm_wr_valid);
  wire chan_drained = !chan_gram_busy && !chan_wr_q && chan_norm_idle;
  wire chan_at_last = (chan_cnt_q == chan_cnt_last);

  // Loader state machine
  reg [2:0] chan_state_d;
  reg chan_write;
  reg chan_erase;
  reg chan_err;
  reg chan_restart;

  always @(*) begin
    chan_state_d = chan_state_q;
    chan_pop = 1'b0;
    chan_write = 1'b0;
    chan_erase = 1'b0;
    chan_err = 1'b0;
    chan_restart = 1'b0;
    case (chan_state_q)
      CHAN_LD_IDLE: begin
        if (chan_claim) begin
          chan_state_d = CHAN_LD_OPEN;
        end
      end
      CHAN_LD_OPEN: begin
        if (chan_hd_valid) begin
          if (chan_tag_equal) begin
            chan_pop = 1'b1;
            chan_restart = 1'b1;
            if (chan_hd_last) begin
              chan_erase = 1'b1;
              chan_err = !chan_ahead_seen_q;
              chan_state_d = CHAN_LD_DRAIN;
            end else begin
              chan_write   = 1'b1;
              chan_state_d = CHAN_LD_LOAD;
            end
          end else if (chan_tag_ahead) begin
            // Keep the beat for a later slot and erase this one
            chan_erase = 1'b1;
            chan_err = !chan_ahead_seen_q;
            chan_state_d = CHAN_LD_DRAIN;
          end else begin
            chan_pop = 1'b1;
            chan_err = !chan_ahead_seen_q;
            if (!chan_hd_last) begin
              chan_state_d = CHAN_LD_SKIP;
            end
          end
        end
      end
      CHAN_LD_LOAD: begin
        if (chan_hd_valid) begin
          chan_pop = 1'b1;
          if (chan_at_last && chan_hd_last) begin
            chan_write   = 1'b1;
            chan_state_d = CHAN_LD_DRAIN;
          end else if (chan_at_last) begin
            chan_erase = 1'b1;
            chan_err = 1'b1;
            chan_state_d = CHAN_LD_FLUSH;
          end else if (chan_hd_last) begin
            chan_erase = 1'b1;
            chan_err = 1'b1;
            chan_state_d = CHAN_LD_DRAIN;
          end else begin
            chan_write = 1'b1;
          end
        end
      end
      CHAN_LD_SKIP, CHAN_LD_FLUSH: begin
        if (chan_hd_valid) begin
          chan_pop = 1'b1;
          if (chan_hd_last) begin
            chan_state_d = (chan_state_q == CHAN_LD_SKIP) ? CHAN_LD_OPEN : CHAN_LD_DRAIN;
          end
        end
      end
      CHAN_LD_DRAIN: begin
        if (chan_drained) begin
          chan_state_d = CHAN_LD_IDLE;
        end
      end
      default: begin
        chan_state_d = CHAN_LD_IDLE;
      end
    endcase
  end

  wire chan_finish = (chan_state_q == CHAN_LD_DRAIN) && chan_drained;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_state_q <= CHAN_LD_IDLE;
      chan_tag_q <= {BZ_TAG_W{1'b0}};
      chan_ncode_q <= BZ_N64;
      chan_mask_q <= {BZ_NUSR{1'b0}};
      chan_plane_q <= 1'b0;
      chan_gbuf_q <= {CHAN_GBUF_W{1'b0}};
      chan_erased_q <= 1'b0;
      chan_ahead_seen_q <= 1'b0;
      chan_cnt_q <= {CHAN_CNT_W{1'b0}};
      chan_plane_ptr_q <= 1'b0;
      chan_gbuf_ptr_q <= {CHAN_GBUF_W{1'b0}};
      chan_ld_done <= 1'b0;
      chan_ld_erased <= 1'b0;
      chan_ld_plane <= 1'b0;
      chan_ld_gbuf <= {CHAN_GBUF_W{1'b0}};
      chan_ev_chan_err <= 1'b0;
    end else begin
      chan_state_q <= chan_state_d;
      chan_ev_chan_err <= chan_err;
      chan_ld_done <= chan_finish;

      if (chan_claim) begin
        chan_tag_q <= ctrl_ld_desc[BZ_D_TAG_LSB+:BZ_TAG_W];
        chan_ncode_q <= ctrl_ld_desc[BZ_D_NCODE_LSB+:2];
        chan_mask_q <= ctrl_ld_desc[BZ_D_MASK_LSB+:BZ_NUSR];
        chan_plane_q <= chan_plane_ptr_q;
        chan_gbuf_q <= chan_gbuf_ptr_q;
        chan_erased_q <= 1'b0;
      end
      if (chan_erase) begin
        chan_erased_q <= 1'b1;
      end

      // One error per packet, also when its first beat waits through several slots
      if (chan_state_q == CHAN_LD_OPEN && chan_hd_valid) begin
        chan_ahead_seen_q <= !chan_pop;
      end

      if (chan_restart) begin
        chan_cnt_q <= {{(CHAN_CNT_W - 1) {1'b0}}, 1'b1};
      end else if (chan_pop && chan_state_q == CHAN_LD_LOAD) begin
        chan_cnt_q <= chan_cnt_q + 1'b1;
      end

      if (chan_finish) begin
        chan_ld_erased <= chan_erased_q;
        chan_ld_plane <= chan_plane_q;
        chan_ld_gbuf <= chan_gbuf_q;
        chan_plane_ptr_q <= !chan_plane_ptr_q;
        chan_gbuf_ptr_q <= (chan_gbuf_ptr_q == CHAN_GBUF_LAST) ? {CHAN_GBUF_W{1'b0}} :
            chan_gbuf_ptr_q + 1'b1;
      end
    end
  end

  // Plane and G buffer ownership, set by the claim and cleared by the release
  wire [BZ_NPLANE-1:0] chan_plane_set = {BZ_NPLANE{chan_claim}} & chan_plane_next;
  wire [BZ_NPLANE-1:0] chan_plane_clr = {BZ_NPLANE{mf_plane_release}} &
      ({{(BZ_NPLANE - 1) {1'b0}}, 1'b1} << mf_plane_release_idx);
  wire [BZ_NGBUF-1:0] chan_gbuf_set = {BZ_NGBUF{chan_claim}} & chan_gbuf_next;
  wire [BZ_NGBUF-1:0] chan_gbuf_clr = {BZ_NGBUF{seq_gbuf_release}} &
      ({{(BZ_NGBUF - 1) {1'b0}}, 1'b1} << seq_gbuf_release_idx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_plane_busy_q <= {BZ_NPLANE{1'b0}};
      chan_gbuf_busy_q  <= {BZ_NGBUF{1'b0}};
    end else begin
      chan_plane_busy_q <= (chan_plane_busy_q & ~chan_plane_clr) | chan_plane_set;
      chan_gbuf_busy_q  <= (chan_gbuf_busy_q & ~chan_gbuf_clr) | chan_gbuf_set;
    end
  end

  // Beat register for the bank write and the Gram engine
  reg [BZ_H_WORD_W-1:0] chan_wr_data_q;
  reg [2:0] chan_wr_user_q;
  reg [BZ_H_ADDR_W-1:0] chan_wr_addr_q;
  wire [CHAN_CNT_W-1:0] chan_beat_idx = chan_restart ? {CHAN_CNT_W{1'b0}} : chan_cnt_q;
  reg [BZ_H_WORD_W-1:0] chan_pack;

  always @(*) begin
    for (lane = 0; lane < BZ_NGRP; lane = lane + 1) begin
      chan_pack[lane*2*BZ_CHN_W+:BZ_CHN_W] = chan_hd_data[lane*BZ_LANE_W+:BZ_CHN_W];
      chan_pack[lane*2*BZ_CHN_W+BZ_CHN_W+:BZ_CHN_W] =
          chan_hd_data[lane*BZ_LANE_W+BZ_LANE_W/2+:BZ_CHN_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_wr_q <= 1'b0;
      chan_wr_user_q <= 3'd0;
    end else begin
      chan_wr_q <= chan_write;
      if (chan_write) begin
        chan_wr_user_q <= chan_beat_idx[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (chan_write) begin
      chan_wr_data_q <= chan_pack;
      chan_wr_addr_q <= chan_beat_idx[CHAN_CNT_W-1:3];
    end
  end

  // H^H read request
  // The read is registered at the ports on both sides, because the banks
  // are spread over the whole unit and neither the request nor the plane
  // select of the read words fits in a cycle with the wire to the matched
  // filter. The words leave three cycles after the request.
  reg chan_h_rd_en_q;
  reg chan_h_rd_plane_q;
  reg [BZ_H_ADDR_W-1:0] chan_h_rd_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_h_rd_en_q <= 1'b0;
      chan_h_rd_plane_q <= 1'b0;
    end else begin
      chan_h_rd_en_q <= mf_h_rd_en;
      chan_h_rd_plane_q <= mf_h_rd_plane;
    end
  end

  always @(posedge clk) begin
    chan_h_rd_addr_q <= mf_h_rd_addr;
  end

  // H^H planes. The loader writes one bank of its plane while the matched
  // filter reads all banks of the other plane.
  reg chan_rd_plane_q;
  wire [BZ_NPLANE*BZ_NUSR*BZ_H_WORD_W-1:0] chan_h_all;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_rd_plane_q <= 1'b0;
    end else if (chan_h_rd_en_q) begin
      chan_rd_plane_q <= chan_h_rd_plane_q;
    end
  end

  generate
    for (gp = 0; gp < BZ_NPLANE; gp = gp + 1) begin : g_plane
      for (gu = 0; gu < BZ_NUSR; gu = gu + 1) begin : g_bank
        wire bank_wr = chan_wr_q && (chan_plane_q == gp) && (chan_wr_user_q == gu);
        wire bank_rd = chan_h_rd_en_q && (chan_h_rd_plane_q == gp);

        bz_ram_sp #(
            .WIDTH (BZ_H_WORD_W),
            .DEPTH (BZ_H_DEPTH),
            .ADDR_W(BZ_H_ADDR_W)
        ) u_h_ram (
            .clk(clk),
            .ram_en(bank_wr || bank_rd),
            .ram_we(bank_wr),
            .ram_addr(bank_wr ? chan_wr_addr_q : chan_h_rd_addr_q),
            .ram_wdata(chan_wr_data_q),
            .ram_rdata(chan_h_all[(gp*BZ_NUSR+gu)*BZ_H_WORD_W+:BZ_H_WORD_W])
        );
      end
    end
  endgenerate

  reg [BZ_NUSR*BZ_H_WORD_W-1:0] chan_h_rd_data_q;

  always @(posedge clk) begin
    chan_h_rd_data_q <= chan_rd_plane_q ? chan_h_all[BZ_NUSR*BZ_H_WORD_W+:BZ_NUSR*BZ_H_WORD_W] :
        chan_h_all[0+:BZ_NUSR*BZ_H_WORD_W];
  end

  assign chan_h_rd_data = chan_h_rd_data_q;

  // Gram engine and normalization
  wire [CHAN_K_W-1:0] chan_norm_k;
  wire [CHAN_GD_BUS_W-1:0] chan_norm_gd;
  wire [CHAN_GO_BUS_W-1:0] chan_norm_go;

  bz_chan_gram u_gram (
      .clk(clk),
      .rst_n(rst_n),
      .gram_in_valid(chan_wr_q),
      .gram_in_data(chan_wr_data_q),
      .gram_in_user(chan_wr_user_q),
      .gram_in_group(chan_wr_addr_q[2:0]),
      .gram_in_k(chan_wr_addr_q[BZ_H_ADDR_W-1:3]),
      .gram_busy(chan_gram_busy),
      .gram_out_valid(chan_norm_in_valid),
      .gram_out_k(chan_norm_k),
      .gram_out_gd(chan_norm_gd),
      .gram_out_go(chan_norm_go)
  );

  bz_chan_norm u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .norm_in_valid(chan_norm_in_valid),
      .norm_in_gd(chan_norm_gd),
      .norm_in_go(chan_norm_go),
      .norm_in_mask(chan_mask_q),
      .norm_in_k(chan_norm_k),
      .norm_in_gbuf(chan_gbuf_q),
      .norm_wr_valid(chan_norm_wr_valid),
      .seq_g_rd_en(seq_g_rd_en),
      .seq_g_rd_buf(seq_g_rd_buf),
      .seq_g_rd_addr(seq_g_rd_addr),
      .chan_g_rd_data(chan_g_rd_data),
      .mf_gexp_rd_en(mf_gexp_rd_en),
      .mf_gexp_rd_buf(mf_gexp_rd_buf),
      .mf_gexp_rd_addr(mf_gexp_rd_addr),
      .chan_gexp_rd_data(chan_gexp_rd_data)
  );

  // Subcarriers between the Gram engine and the G buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_norm_pend_q <= {CHAN_PEND_W{1'b0}};
    end else if (chan_norm_in_valid && !chan_norm_wr_valid) begin
      chan_norm_pend_q <= chan_norm_pend_q + 1'b1;
    end else if (chan_norm_wr_valid && !chan_norm_in_valid) begin
      chan_norm_pend_q <= chan_norm_pend_q - 1'b1;
    end
  end

endmodule
