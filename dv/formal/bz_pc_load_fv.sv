// Formal harness of the precoder loader: plane pair ownership, the tokens of
// each slot, and the one port of every H plane bank
module bz_pc_load_fv (
    input logic clk,
    input logic rst_n,
    input logic s_chn_tvalid,
    input logic [255:0] s_chn_tdata,
    input logic [3:0] s_chn_tuser,
    input logic s_chn_tlast,
    input logic ctl_desc_valid,
    input logic [41:0] ctl_desc,
    input logic inv_c_ready,
    input logic pow_h_req,
    input logic pow_h_pair,
    input logic [10:0] pow_h_addr,
    input logic ant_h_req,
    input logic ant_h_pair,
    input logic [10:0] ant_h_addr,
    input logic [1:0] pow_prep_done,
    input logic [1:0] ant_use_done,
    input logic sym_slot_ready
);

  `include "bz_pc_defs.vh"

  logic s_chn_tready;
  logic ld_desc_take;
  logic ld_c_valid;
  logic [PC_CWORD_W-1:0] ld_c_word;
  logic [PC_MASK_W-1:0] ld_c_mask;
  logic [PC_TOK_W-1:0] ld_c_tok;
  logic ld_h_gnt;
  logic [PC_HROW_W-1:0] ld_h_pow_rdata;
  logic [PC_HROW_W-1:0] ld_h_ant_rdata;
  logic [PC_NPAIR-1:0] ld_alloc;
  logic ld_slot_valid;
  logic [PC_SLOT_W-1:0] ld_slot;
  logic ld_chn_err;

  bz_pc_load dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_chn_tvalid(s_chn_tvalid),
      .s_chn_tready(s_chn_tready),
      .s_chn_tdata(s_chn_tdata),
      .s_chn_tuser(s_chn_tuser),
      .s_chn_tlast(s_chn_tlast),
      .ctl_desc_valid(ctl_desc_valid),
      .ctl_desc(ctl_desc),
      .ld_desc_take(ld_desc_take),
      .ld_c_valid(ld_c_valid),
      .inv_c_ready(inv_c_ready),
      .ld_c_word(ld_c_word),
      .ld_c_mask(ld_c_mask),
      .ld_c_tok(ld_c_tok),
      .pow_h_req(pow_h_req),
      .pow_h_pair(pow_h_pair),
      .pow_h_addr(pow_h_addr),
      .ld_h_gnt(ld_h_gnt),
      .ld_h_pow_rdata(ld_h_pow_rdata),
      .ant_h_req(ant_h_req),
      .ant_h_pair(ant_h_pair),
      .ant_h_addr(ant_h_addr),
      .ld_h_ant_rdata(ld_h_ant_rdata),
      .pow_prep_done(pow_prep_done),
      .ant_use_done(ant_use_done),
      .ld_alloc(ld_alloc),
      .ld_slot_valid(ld_slot_valid),
      .sym_slot_ready(sym_slot_ready),
      .ld_slot(ld_slot),
      .ld_chn_err(ld_chn_err)
  );

  // Loader state seen by the properties
  wire [PC_NPAIR-1:0] prep_busy = dut.ld_prep_q;
  wire [PC_NPAIR-1:0] use_busy = dut.ld_use_q;
  wire [PC_NPAIR-1:0] pair_set = dut.ld_pair_set;
  wire take_head = dut.ld_take_head;
  wire slot_end = dut.ld_slot_end;
  wire tok_push = dut.ld_tok_push;
  wire [PC_TOK_W-1:0] push_tok = dut.ld_tok;

  wire c_xfer = ld_c_valid && inv_c_ready;
  wire [PC_TAG_W-1:0] c_tag = ld_c_tok[PC_TOK_TAG_LSB+:PC_TAG_W];
  wire c_pair = ld_c_tok[PC_TOK_PAIR_BIT];
  wire c_first = ld_c_tok[PC_TOK_FIRST_BIT];
  wire c_last = ld_c_tok[PC_TOK_LAST_BIT];
  wire c_abort = ld_c_tok[PC_TOK_ABORT_BIT];
  wire c_skip = c_abort && c_first;
  wire c_close = c_last || (c_abort && !c_first);
  wire push_skip = push_tok[PC_TOK_ABORT_BIT] && push_tok[PC_TOK_FIRST_BIT];

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Channel source: a beat offered and not taken is held, its tag and TLAST
  // with it, because the framer decides on a first beat a cycle after it
  // looks at it
  logic chn_wait_q;
  logic [3:0] chn_tuser_q;
  logic chn_tlast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chn_wait_q <= 1'b0;
    end else begin
      chn_wait_q <= s_chn_tvalid && !s_chn_tready;
    end
  end

  always_ff @(posedge clk) begin
    chn_tuser_q <= s_chn_tuser;
    chn_tlast_q <= s_chn_tlast;
  end

  always_comb begin
    if (rst_n && chn_wait_q) begin
      assume (s_chn_tvalid && s_chn_tuser == chn_tuser_q && s_chn_tlast == chn_tlast_q);
    end
  end

  // Descriptor queue: the head is held until taken and carries the next tag.
  // Every slot has N = 64, which keeps the beat counter short.
  logic [PC_TAG_W-1:0] take_tag_q;
  logic head_q;
  logic [PC_DESC_W-1:0] head_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_tag_q <= '0;
      head_q <= 1'b0;
    end else begin
      take_tag_q <= take_tag_q + ld_desc_take;
      head_q <= ctl_desc_valid && !ld_desc_take;
    end
  end

  always_ff @(posedge clk) head_desc_q <= ctl_desc;

  always_comb begin
    if (rst_n) begin
      if (ctl_desc_valid) begin
        assume (ctl_desc[PC_DESC_TAG_LSB+:PC_TAG_W] == take_tag_q);
        assume (ctl_desc[PC_DESC_NCODE_LSB+:PC_NCODE_W] == PC_N64);
      end
      if (head_q) begin
        assume (ctl_desc_valid && ctl_desc == head_desc_q);
      end
    end
  end

  // Ghost record of each pair, as its neighbours see it: owning slot (tag and
  // place among ended slots), the preparing and using parts still held, and
  // whether the inverse has taken the slot's closing token
  logic [PC_NPAIR-1:0] g_prep;
  logic [PC_NPAIR-1:0] g_use;
  logic [PC_NPAIR-1:0] g_closed;
  logic [PC_TAG_W-1:0] g_tag[PC_NPAIR];
  logic [4:0] g_seq[PC_NPAIR];
  logic [4:0] end_cnt;
  logic [4:0] use_cnt;
  logic [2:0] work[PC_NPAIR];

  // Releases the neighbours give: the symbols unit releases the ended slots
  // in order, and the release of a slot that owns a pair names that pair
  logic [PC_NPAIR-1:0] use_match;
  always_comb begin
    for (int p = 0; p < PC_NPAIR; p++) begin
      use_match[p] = g_use[p] && g_seq[p] == use_cnt;
    end
  end

  wire use_pulse = ant_use_done != '0;
  wire [PC_NPAIR-1:0] use_clear = use_pulse ? use_match : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_prep <= '0;
      g_use <= '0;
      g_closed <= '0;
      end_cnt <= '0;
      use_cnt <= '0;
      for (int p = 0; p < PC_NPAIR; p++) begin
        work[p] <= '0;
        g_tag[p] <= '0;
        g_seq[p] <= '0;
      end
    end else begin
      end_cnt <= end_cnt + slot_end;
      use_cnt <= use_cnt + use_pulse;
      for (int p = 0; p < PC_NPAIR; p++) begin
        if (pair_set[p]) begin
          g_prep[p] <= 1'b1;
          g_use[p] <= 1'b1;
          g_closed[p] <= 1'b0;
          g_tag[p] <= dut.ld_desc_tag;
          g_seq[p] <= end_cnt;
        end else begin
          if (pow_prep_done[p]) begin
            g_prep[p] <= 1'b0;
          end
          if (use_clear[p]) begin
            g_use[p] <= 1'b0;
          end
          if (c_xfer && !c_skip && c_close && c_pair == p) begin
            g_closed[p] <= 1'b1;
          end
        end
        work[p] <= work[p] + 3'(tok_push && !push_skip && push_tok[PC_TOK_PAIR_BIT] == p) -
            3'(c_xfer && !c_skip && c_pair == p);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (pow_prep_done != 2'b11);
      assume (ant_use_done != 2'b11);
      for (int p = 0; p < PC_NPAIR; p++) begin
        // The power unit ends a slot once, after its closing token. The
        // tokens are left out of the use task.
`ifdef PC_FV_USE
        assume (!pow_prep_done[p] || g_prep[p]);
`else
        assume (!pow_prep_done[p] || (g_prep[p] && g_closed[p]));
`endif
      end
`ifndef PC_FV_TOKENS
      // The symbols unit releases the ended slots in order, naming the pair
      // of a slot that owns one. The token task leaves the releases free.
      assume (!use_pulse || end_cnt != use_cnt);
      for (int p = 0; p < PC_NPAIR; p++) begin
        if (use_pulse && use_match[p]) begin
          assume (ant_use_done[p]);
        end
      end
`endif
`ifdef PC_FV_BANKS
      // The power unit reads the pair being prepared, the antennas unit a
      // pair in use whose preparation has ended
      assume (!pow_h_req || prep_busy[pow_h_pair]);
      assume (!ant_h_req || (use_busy[ant_h_pair] && !prep_busy[ant_h_pair]));

      // The pair of the slot being loaded stays owned, which the use and
      // token tasks prove as a_p_loading_use and a_p_loading_prep
      assume (!dut.ld_in_data || (prep_busy[dut.ld_slot_pair_q] && use_busy[dut.ld_slot_pair_q]));
`endif
    end
  end

  // Last token taken by the inverse
  logic tok_seen_q;
  logic tok_closed_q;
  logic [PC_TAG_W-1:0] tok_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_seen_q <= 1'b0;
      tok_closed_q <= 1'b0;
      tok_tag_q <= '0;
    end else if (c_xfer) begin
      tok_seen_q <= 1'b1;
      tok_closed_q <= c_close || c_skip;
      tok_tag_q <= c_tag;
    end
  end

`ifndef PC_FV_BANKS
`ifndef PC_FV_NO_HELPERS
  // Induction helpers of the framer's registered decision: a first beat let
  // in was looked at a cycle before, after it had waited a cycle with the
  // beat register empty, what allowed it still holds, and the framer decides
  // nothing in the cycle of a registered pop. The room for Gram words is left
  // out, as no property needs it.
  always_comb begin
    if (rst_n && dut.ld_head_go_q) begin
      h_head_go: assert (dut.ld_in_head && !dut.ld_in_valid_q && dut.ld_port_wait_q &&
          s_chn_tvalid && !dut.ld_desc_take_q &&
          (dut.ld_tag_equal ? (ctl_desc_valid && dut.ld_free_any && dut.ld_tokq_in_ready &&
           dut.ld_slotq_room) : dut.ld_tag_behind));
`ifdef PC_FV_USE
      h_head_go_ledger: assert (!dut.ld_tag_equal || dut.ld_ledger_room);
`endif
    end
    if (rst_n) begin
      h_fifo_levels: assert (dut.u_tokq.count_q <= 3'd4 && dut.u_slotq.count_q <= 4'd8);
    end
  end
`endif
`endif

`ifdef PC_FV_USE
  for (genvar gp = 0; gp < PC_NPAIR; gp++) begin : g_use_pair
    always_comb begin
      if (rst_n) begin
        // A pair is allocated only while both its busy bits are clear, and
        // each bit is cleared only by its own slot's release
        a_p_alloc_free: assert (!pair_set[gp] || (!prep_busy[gp] && !use_busy[gp]));
        a_p_prep_ghost: assert (prep_busy[gp] == g_prep[gp]);
        a_p_use_ghost: assert (use_busy[gp] == g_use[gp]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_p_alloc_one: assert (pair_set != 2'b11);

      // A skipped slot's release changes no busy bit
      if (use_pulse && use_match == '0) begin
        a_p_skip_ignored: assert (dut.ld_use_clr == '0);
      end

      // The slot being loaded holds the using part of its pair
      a_p_loading_use: assert (!dut.ld_in_data || g_use[dut.ld_slot_pair_q]);
    end
  end

`ifndef PC_FV_NO_HELPERS
  // Induction helpers: the ledger's cursors are the ghost counts, every
  // pending entry tells whether its slot holds a pair, and a pair's owner is
  // pending or is the slot being loaded
  wire [4:0] pending = end_cnt - use_cnt;

  always_comb begin
    if (rst_n) begin
      h_ledger_wr: assert (dut.ld_led_wr_q == end_cnt);
      h_ledger_use: assert (dut.ld_led_use_q == use_cnt);
      h_pending: assert (pending <= 5'd16);
      h_pending_data: assert (!dut.ld_in_data || pending < 5'd16);
      h_owners: assert (!(g_use[0] && g_use[1]) || g_seq[0] != g_seq[1]);
      if (dut.ld_in_data) begin
        h_loading: assert (g_seq[dut.ld_slot_pair_q] == end_cnt);
      end
    end
  end

  for (genvar gp = 0; gp < PC_NPAIR; gp++) begin : g_use_help
    always_comb begin
      if (rst_n && g_use[gp]) begin
        h_owner_live: assert (5'(g_seq[gp] - use_cnt) < pending ||
            (dut.ld_in_data && dut.ld_slot_pair_q == gp && g_seq[gp] == end_cnt));
      end
    end
  end

  for (genvar gd = 0; gd < 16; gd++) begin : g_ledger_help
    wire [4:0] seq = use_cnt + 5'(gd);
    wire held = (g_use[0] && g_seq[0] == seq) || (g_use[1] && g_seq[1] == seq);

    always_comb begin
      if (rst_n && 5'(gd) < pending) begin
        h_entry: assert (dut.ld_ledger_q[seq[3:0]] == held);
      end
    end
  end
`endif
`endif

`ifdef PC_FV_TOKENS
  for (genvar gp = 0; gp < PC_NPAIR; gp++) begin : g_tok_pair
    always_comb begin
      if (rst_n) begin
        a_p_prep_ghost: assert (prep_busy[gp] == g_prep[gp]);

        // Every token of a loaded slot carries its own pair, which is still
        // being prepared and not yet closed to the inverse
        if (ld_c_valid && !c_skip && c_pair == gp) begin
          a_p_tok_pair: assert (g_prep[gp] && !g_closed[gp] && g_tag[gp] == c_tag);
        end

        // No release of the preparing part while the loader holds a token
        // of the pair
        if (pow_prep_done[gp]) begin
          a_p_prep_idle: assert (work[gp] == 0);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // The slot being loaded holds the preparing part of its pair
      a_p_loading_prep: assert (!dut.ld_in_data ||
          (g_prep[dut.ld_slot_pair_q] && !g_closed[dut.ld_slot_pair_q] &&
           g_tag[dut.ld_slot_pair_q] == dut.ld_slot_tag_q));

      // Tokens in slot order, nothing after a slot's last or abort token, and
      // a skipped slot's abort token alone, at subcarrier 0
      if (ld_c_valid && tok_seen_q) begin
        a_p_tok_order: assert (tok_closed_q ? c_tag == tok_tag_q + 1'b1 : c_tag == tok_tag_q);
      end
      if (ld_c_valid && c_skip) begin
        a_p_skip_tok: assert (!c_last && ld_c_tok[PC_TOK_K_LSB+:8] == 8'd0 &&
            (!tok_seen_q || tok_closed_q));
      end
      if (ld_c_valid && c_abort && !c_first) begin
        a_p_abort_tok: assert (!c_last);
      end
      if (ld_c_valid && !c_abort && c_first) begin
        a_p_first_tok: assert (ld_c_tok[PC_TOK_K_LSB+:8] == 8'd0);
      end
    end
  end

`ifndef PC_FV_NO_HELPERS
  // Induction helpers. Tags run from the last token taken through the token
  // queue to the framer: each token keeps the tag of the one before or, after
  // a closing or skipped slot's token, takes the next. Every queued token of
  // a loaded slot carries a pair still being prepared for its tag, and the
  // ghost count of a pair's queued tokens matches the queue.
  wire [1:0] q_rd = dut.u_tokq.rd_ptr_q;
  wire [2:0] q_count = dut.u_tokq.count_q;
  wire [PC_TOK_W-1:0] q_tok[4];
  wire [3:0] q_valid;
  wire [3:0] q_ends;
  wire [PC_TAG_W-1:0] q_next[5];
  logic [2:0] q_work[PC_NPAIR];

  assign q_next[0] = !tok_seen_q ? '0 : tok_tag_q + tok_closed_q;

  for (genvar gj = 0; gj < 4; gj++) begin : g_q
    assign q_tok[gj] = dut.u_tokq.mem_q[2'(q_rd + 2'(gj))][PC_TOK_W-1:0];
    assign q_valid[gj] = 3'(gj) < q_count;
    wire skip = q_tok[gj][PC_TOK_ABORT_BIT] && q_tok[gj][PC_TOK_FIRST_BIT];
    wire close = q_tok[gj][PC_TOK_LAST_BIT] ||
        (q_tok[gj][PC_TOK_ABORT_BIT] && !q_tok[gj][PC_TOK_FIRST_BIT]);
    wire [PC_TAG_W-1:0] tag = q_tok[gj][PC_TOK_TAG_LSB+:PC_TAG_W];
    wire pair = q_tok[gj][PC_TOK_PAIR_BIT];
    assign q_ends[gj] = skip || close;
    assign q_next[gj+1] = q_valid[gj] ? tag + q_ends[gj] : q_next[gj];

    always_comb begin
      if (rst_n && q_valid[gj]) begin
        h_q_tag: assert (tag == q_next[gj]);
        if (gj > 0 && skip) begin
          h_q_skip_after: assert (q_ends[gj-1]);
        end
        if (gj == 0 && skip) begin
          h_q_skip_first: assert (!tok_seen_q || tok_closed_q);
        end
        h_q_shape: assert ((!skip || (!q_tok[gj][PC_TOK_LAST_BIT] &&
            q_tok[gj][PC_TOK_K_LSB+:8] == 8'd0)) &&
            (!(q_tok[gj][PC_TOK_ABORT_BIT] && !q_tok[gj][PC_TOK_FIRST_BIT]) ||
             !q_tok[gj][PC_TOK_LAST_BIT]) &&
            (q_tok[gj][PC_TOK_ABORT_BIT] || !q_tok[gj][PC_TOK_FIRST_BIT] ||
             q_tok[gj][PC_TOK_K_LSB+:8] == 8'd0));
        if (!skip) begin
          h_q_pair: assert (g_prep[pair] && !g_closed[pair] && g_tag[pair] == tag);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PC_NPAIR; p++) begin
      q_work[p] = '0;
      for (int j = 0; j < 4; j++) begin
        if (q_valid[j] && !(q_tok[j][PC_TOK_ABORT_BIT] && q_tok[j][PC_TOK_FIRST_BIT]) &&
            q_tok[j][PC_TOK_PAIR_BIT] == p) begin
          q_work[p] = q_work[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      h_q_count: assert (q_count <= 3'd4 && dut.u_tokq.wr_ptr_q == 2'(q_rd + 2'(q_count)));
      h_q_work0: assert (work[0] == q_work[0]);
      h_q_work1: assert (work[1] == q_work[1]);
      h_q_framer: assert (dut.ld_tag_q == q_next[4]);
      h_slot_n: assert (dut.ld_slot_ncode_q == PC_N64 && dut.ld_slot_last_q == 14'd4095 &&
          dut.ld_beat_q <= (dut.ld_in_data ? 14'd4095 : 14'd4096));
      if (dut.ld_in_data && dut.ld_beat_q[5:0] != 6'd0) begin
        h_q_room: assert (q_count < 3'd4);
      end
      h_take_tag: assert (take_tag_q + dut.ld_desc_take_q == dut.ld_tag_q + dut.ld_in_data);
      if (dut.ld_in_data) begin
        h_slot_tag: assert (dut.ld_slot_tag_q == dut.ld_tag_q);
      end
      if (!dut.ld_in_data && q_count != 0) begin
        h_q_last_ends: assert (q_ends[3'(q_count - 1'b1)]);
      end
      if (!dut.ld_in_data && q_count == 0 && tok_seen_q) begin
        h_taken_ends: assert (tok_closed_q);
      end
    end
  end
`endif
`endif

`ifdef PC_FV_BANKS
  // One access per bank and cycle on each plane: the loader's row write, the
  // antennas unit's read and the power unit's granted read
  wire [1:0] plane_wr;
  wire [1:0] plane_ant;
  wire [1:0] plane_pow;

  assign plane_wr[0] = dut.u_hram.g_plane[0].plane_wr;
  assign plane_wr[1] = dut.u_hram.g_plane[1].plane_wr;
  assign plane_ant[0] = dut.u_hram.g_plane[0].plane_ant;
  assign plane_ant[1] = dut.u_hram.g_plane[1].plane_ant;
  assign plane_pow[0] = dut.u_hram.g_plane[0].plane_pow;
  assign plane_pow[1] = dut.u_hram.g_plane[1].plane_pow;

  for (genvar gp = 0; gp < PC_NPAIR; gp++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        a_b_one_access: assert (2'(plane_wr[gp]) + 2'(plane_ant[gp]) + 2'(plane_pow[gp]) <= 2'd1);
        a_b_wr_owned: assert (!plane_wr[gp] || (prep_busy[gp] && use_busy[gp]));

        // The power unit reads only with its request and the grant, and never
        // in a cycle in which the loader writes a row into either plane
        a_b_pow_read: assert (!plane_pow[gp] || (pow_h_req && ld_h_gnt && pow_h_pair == gp));
        a_b_pow_wr: assert (!plane_pow[gp] || plane_wr == '0);
      end
    end
  end
`endif

endmodule
