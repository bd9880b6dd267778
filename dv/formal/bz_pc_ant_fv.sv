// Formal harness of the precoder antennas unit: eight beats per record, one
// packet of 8N beats per block with its TLAST, release markers after every
// earlier beat, and nothing lost or repeated under backpressure
module bz_pc_ant_fv (
    input logic clk,
    input logic rst_n,
    input logic sym_u_valid,
    input logic [287:0] sym_u,
    input logic [6:0] sym_u_f,
    input logic [7:0] sym_u_k,
    input logic sym_u_pair,
    input logic [3:0] sym_u_tag,
    input logic [3:0] sym_u_block,
    input logic sym_u_zero,
    input logic sym_u_erased_all,
    input logic sym_u_erased_last,
    input logic sym_u_release,
    input logic [1535:0] ld_h_ant_rdata,
    input logic m_ant_tready
);

  `include "bz_pc_defs.vh"

  // Packets of N = 64 keep the beat counters short
  localparam logic [PC_NCODE_W-1:0] NCODE = PC_N64;
  localparam logic [7:0] K_LAST = 8'd63;
  localparam logic [8:0] BEAT_LAST = 9'd511;

  logic ant_u_ready;
  logic ant_h_req;
  logic ant_h_pair;
  logic [PC_HADDR_W-1:0] ant_h_addr;
  logic m_ant_tvalid;
  logic [PC_AXIS_W-1:0] m_ant_tdata;
  logic [PC_ANT_TUSER_W-1:0] m_ant_tuser;
  logic m_ant_tlast;
  logic [4:0] ant_sat_count;
  logic ant_block_done;
  logic [PC_NPAIR-1:0] ant_use_done;

  bz_pc_ant dut (
      .clk(clk),
      .rst_n(rst_n),
      .sym_u_valid(sym_u_valid),
      .ant_u_ready(ant_u_ready),
      .sym_u(sym_u),
      .sym_u_f(sym_u_f),
      .sym_u_k(sym_u_k),
      .sym_u_ncode(NCODE),
      .sym_u_pair(sym_u_pair),
      .sym_u_tag(sym_u_tag),
      .sym_u_block(sym_u_block),
      .sym_u_zero(sym_u_zero),
      .sym_u_erased_all(sym_u_erased_all),
      .sym_u_erased_last(sym_u_erased_last),
      .sym_u_release(sym_u_release),
      .ant_h_req(ant_h_req),
      .ant_h_pair(ant_h_pair),
      .ant_h_addr(ant_h_addr),
      .ld_h_ant_rdata(ld_h_ant_rdata),
      .m_ant_tvalid(m_ant_tvalid),
      .m_ant_tready(m_ant_tready),
      .m_ant_tdata(m_ant_tdata),
      .m_ant_tuser(m_ant_tuser),
      .m_ant_tlast(m_ant_tlast),
      .ant_sat_count(ant_sat_count),
      .ant_block_done(ant_block_done),
      .ant_use_done(ant_use_done)
  );

  wire take = sym_u_valid && ant_u_ready;
  wire take_data = take && !sym_u_release;
  wire take_marker = take && sym_u_release;
  wire pop = m_ant_tvalid && m_ant_tready;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Symbols unit rules: an offer is held until taken, the records of a block
  // run from subcarrier 0 to N - 1 with one tag and block index, and a
  // release marker comes only between blocks
  logic offer_q;
  logic [7:0] offer_k_q;
  logic [3:0] offer_tag_q;
  logic [3:0] offer_blk_q;
  logic offer_pair_q;
  logic offer_rel_q;
  logic [7:0] k_next;
  logic [3:0] blk_tag;
  logic [3:0] blk_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      k_next <= '0;
    end else begin
      offer_q <= sym_u_valid && !ant_u_ready;
      if (take_data) begin
        k_next <= (sym_u_k == K_LAST) ? 8'd0 : sym_u_k + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    offer_k_q <= sym_u_k;
    offer_tag_q <= sym_u_tag;
    offer_blk_q <= sym_u_block;
    offer_pair_q <= sym_u_pair;
    offer_rel_q <= sym_u_release;
    if (take_data && sym_u_k == 8'd0) begin
      blk_tag <= sym_u_tag;
      blk_idx <= sym_u_block;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (offer_q) begin
        assume (sym_u_valid && sym_u_k == offer_k_q && sym_u_tag == offer_tag_q &&
            sym_u_block == offer_blk_q && sym_u_pair == offer_pair_q &&
            sym_u_release == offer_rel_q);
      end
      if (sym_u_valid && !sym_u_release) begin
        assume (sym_u_k == k_next);
        if (k_next != 8'd0) begin
          assume (sym_u_tag == blk_tag && sym_u_block == blk_idx);
        end
      end
      if (sym_u_valid && sym_u_release) begin
        assume (k_next == 8'd0);
      end
    end
  end

  // Beats owed: eight for every record taken, one less for every beat sent.
  // Headers of the blocks whose beats are still owed, oldest first.
  logic [5:0] owed;
  logic [8:0] out_beat;
  logic [3:0] hdr_tag[2];
  logic [3:0] hdr_blk[2];
  logic hdr_wr;
  logic hdr_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      out_beat <= '0;
      hdr_wr <= 1'b0;
      hdr_rd <= 1'b0;
    end else begin
      owed <= owed + (take_data ? 6'd8 : 6'd0) - 6'(pop);
      if (pop) begin
        out_beat <= out_beat + 1'b1;
      end
      if (take_data && sym_u_k == 8'd0) begin
        hdr_wr <= !hdr_wr;
      end
      if (pop && out_beat == BEAT_LAST) begin
        hdr_rd <= !hdr_rd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_data && sym_u_k == 8'd0) begin
      hdr_tag[hdr_wr] <= sym_u_tag;
      hdr_blk[hdr_wr] <= sym_u_block;
    end
  end

  // Markers: beats owed by the records ahead of the marker being held, and
  // the marker's pair
  logic mark_live;
  logic mark_pair;
  logic [5:0] mark_owed;
  logic mark_done_q;
  logic done_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_live <= 1'b0;
      mark_done_q <= 1'b0;
    end else begin
      mark_done_q <= dut.ant_marker_done;
      done_pair_q <= mark_pair;
      if (take_marker) begin
        mark_live <= 1'b1;
        mark_pair <= sym_u_pair;
        mark_owed <= owed - 6'(pop);
      end else if (mark_live) begin
        if (dut.ant_marker_done) begin
          mark_live <= 1'b0;
        end
        mark_owed <= mark_owed - 6'(pop);
      end
    end
  end

  // Previous cycle of the output
  logic past_stall;
  logic [PC_ANT_TUSER_W-1:0] past_tuser;
  logic past_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_stall <= 1'b0;
    end else begin
      past_stall <= m_ant_tvalid && !m_ant_tready;
    end
  end

  always_ff @(posedge clk) begin
    past_tuser <= m_ant_tuser;
    past_tlast <= m_ant_tlast;
  end

  wire [4:0] rec_left = (dut.ant_rec_valid_q && !dut.ant_rec_rel_q) ?
      5'd8 - 5'(dut.ant_g_q) : 5'd0;

  always_comb begin
    if (rst_n) begin
      // Every beat owed is in the record, the pipeline or the output FIFO,
      // and the FIFO never overflows
      a_o_owed: assert (owed == 6'(rec_left) + 6'($countones(dut.ant_bv_q)) +
          6'(dut.ant_out_level));
      a_o_no_overflow: assert (!dut.ant_bv_q[9] || dut.ant_out_ready);
      a_o_pop_owed: assert (!pop || owed != 0);

      // One packet a block: TLAST exactly on beat 8N - 1, with the block's
      // tag and index on every beat
      if (m_ant_tvalid) begin
        a_o_tlast: assert (m_ant_tlast == (out_beat == BEAT_LAST));
`ifndef PC_FV_NO_TUSER
        a_o_tuser: assert (m_ant_tuser[PC_TAG_W+:PC_TAG_W] == hdr_tag[hdr_rd] &&
            m_ant_tuser[0+:PC_BLK_W] == hdr_blk[hdr_rd]);
`endif
      end

      // A marker is held until every earlier beat has left, then releases
      // its own pair once
      a_o_marker_wait: assert (!dut.ant_marker_done || (mark_live && mark_owed == 0));
      a_o_use_marker: assert (ant_use_done == '0 ||
          (mark_done_q && ant_use_done == (done_pair_q ? 2'b10 : 2'b01)));
      if (mark_live) begin
        a_o_mark_owed: assert (mark_owed <= owed);
      end
    end
  end

`ifndef PC_FV_NO_HELPERS
  // Induction helpers. Every beat in the output FIFO and the pipeline, and
  // the next beat of the record, sits at its place in the packet counted
  // from the next beat out, and the credit and both FIFOs agree with it.
  wire [4:0] level = dut.ant_out_level;
  wire [3:0] ctl_rd = dut.u_out_ctl.rd_ptr_q;
  logic [4:0] ahead[10];

  always_comb begin
    ahead[9] = level;
    for (int st = 8; st >= 0; st--) begin
      ahead[st] = ahead[st+1] + 5'(dut.ant_bv_q[st+1]);
    end
  end

  wire [8:0] rec_pos = out_beat + 9'(ahead[0]) + 9'(dut.ant_bv_q[0]);

  // Header of the beat that many places behind the next one out, the next
  // block's once the place passes the packet's end. The input cursor is the
  // place the next record starts at.
  function automatic logic hdr_at(input logic [4:0] behind);
    return hdr_rd ^ ((10'(out_beat) + 10'(behind)) >= 10'd512);
  endfunction

  wire [9:0] cursor = 10'(out_beat) + 10'(owed);

  always_comb begin
    if (rst_n) begin
`ifndef PC_FV_NO_TUSER
      h_hdr_count: assert (hdr_wr == (hdr_rd ^ (cursor != 0 && cursor <= 10'd512)));
      if (cursor != 0) begin
        h_hdr_input: assert (hdr_tag[!hdr_wr] == blk_tag && hdr_blk[!hdr_wr] == blk_idx);
      end
      if (dut.ant_rec_valid_q && !dut.ant_rec_rel_q) begin
        h_rec_hdr: assert (dut.ant_rec_tag_q == blk_tag && dut.ant_rec_blk_q == blk_idx);
      end
`endif
    end
  end

  always_comb begin
    if (rst_n) begin
      h_credit: assert (dut.ant_cnt_q == 5'($countones(dut.ant_bv_q)) + level &&
          dut.ant_cnt_q <= 5'd16);
      h_fifos: assert (dut.ant_ctl_level == level && level <= 5'd16 &&
          dut.u_out_data.rd_ptr_q == ctl_rd &&
          dut.u_out_data.wr_ptr_q == 4'(ctl_rd + 4'(level)) &&
          dut.u_out_ctl.wr_ptr_q == 4'(ctl_rd + 4'(level)) &&
          dut.u_out_data.count_q == level && dut.u_out_ctl.count_q == level);
      h_next_rec: assert (out_beat + 9'(owed) == {k_next[5:0], 3'd0} && k_next[7:6] == 2'd0);
      h_marker: assert (mark_live == (dut.ant_rec_valid_q && dut.ant_rec_rel_q));
      if (mark_live) begin
        h_mark_owed: assert (mark_owed == owed && mark_pair == dut.ant_rec_pair_q);
      end
      if (dut.ant_rec_valid_q && !dut.ant_rec_rel_q) begin
        h_rec: assert (rec_pos == {dut.ant_rec_k_q[5:0], dut.ant_g_q} &&
            dut.ant_rec_k_q[7:6] == 2'd0 && dut.ant_rec_ncode_q == NCODE);
      end
    end
  end

  for (genvar gs = 0; gs < 10; gs++) begin : g_stage
    wire [8:0] pos = out_beat + 9'(ahead[gs]);

    always_comb begin
      if (rst_n && dut.ant_bv_q[gs]) begin
        h_stage_last: assert (dut.ant_bc_q[gs][2] == (pos == BEAT_LAST));
`ifndef PC_FV_NO_TUSER
        h_stage_hdr: assert (dut.ant_bc_q[gs][4+:4] == hdr_tag[hdr_at(ahead[gs])] &&
            dut.ant_bc_q[gs][8+:4] == hdr_blk[hdr_at(ahead[gs])]);
`endif
      end
    end
  end

  for (genvar gj = 0; gj < 16; gj++) begin : g_entry
    wire [8:0] pos = out_beat + 9'(gj);

    always_comb begin
      if (rst_n && 5'(gj) < level) begin
        h_entry_last: assert (dut.u_out_ctl.mem_q[4'(ctl_rd + 4'(gj))][9] == (pos == BEAT_LAST));
`ifndef PC_FV_NO_TUSER
        h_entry_hdr: assert (dut.u_out_ctl.mem_q[4'(ctl_rd + 4'(gj))][4+:4] == hdr_tag[hdr_at(5'(gj))] &&
            dut.u_out_ctl.mem_q[4'(ctl_rd + 4'(gj))][0+:4] == hdr_blk[hdr_at(5'(gj))]);
`endif
      end
    end
  end

`endif

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // The stream holds still while stalled
      if (past_stall) begin
        a_o_hold: assert (m_ant_tvalid && m_ant_tuser == past_tuser && m_ant_tlast == past_tlast);
      end
    end
  end

endmodule
