// Formal harness of the demapper's LLR FIFO
module bz_demap_fifo_fv (
    clk,
    rst_n,
    ff_in_valid,
    ff_in_beat0,
    ff_in_beat1,
    m_llr_tready,
    track_arm,
    track_lane
);
  `include "bz_defs.vh"
  `include "bz_demap.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] ff_in_valid;
  input logic [DM_BEAT_W-1:0] ff_in_beat0;
  input logic [DM_BEAT_W-1:0] ff_in_beat1;
  input logic m_llr_tready;
  input logic track_arm;
  input logic track_lane;

  logic m_llr_tvalid;
  logic [BZ_LLR_DATA_W-1:0] m_llr_tdata;
  logic [BZ_LLR_TID_W-1:0] m_llr_tid;
  logic [BZ_LLR_TUSER_W-1:0] m_llr_tuser;
  logic m_llr_tlast;

  bz_demap_fifo dut (.*);

  wire [DM_BEAT_W-1:0] out_beat = {m_llr_tlast, m_llr_tuser, m_llr_tid, m_llr_tdata};
  wire pop = m_llr_tvalid && m_llr_tready;
  wire [1:0] in_count = {1'b0, ff_in_valid[0]} + {1'b0, ff_in_valid[1]};

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Beats inside the FIFO
  logic [DM_RSV_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + in_count - pop;
  end

  // The demapper reserves room before it sends, so the FIFO never sees more
  // than its capacity
  always_comb begin
    if (rst_n) assume (held + in_count <= DM_FIFO_CAP);
  end

  // Beats counted from the FIFO state
  wire [1:0] out_words = {1'b0, dut.ff_out_valid_q[0]} + {1'b0, dut.ff_out_valid_q[1]};
  wire [DM_RSV_W-1:0] held_state = dut.ff_stage_cnt_q
      + 4 * (dut.ff_word_valid_q + dut.ff_words_q + dut.ff_rd_pend_q + out_words)
      - dut.ff_out_beat_q;

  // RAM pointer distance modulo the ring size
  wire [DM_FIFO_ADDR_W:0] ptr_dist = dut.ff_wr_ptr_q >= dut.ff_rd_ptr_q ? dut.ff_wr_ptr_q - dut.ff_rd_ptr_q
      : DM_FIFO_WORDS + dut.ff_wr_ptr_q - dut.ff_rd_ptr_q;

  // Previous cycle
  logic past_ok = 1'b0;
  logic past_stall;
  logic [DM_BEAT_W-1:0] past_beat;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_stall <= m_llr_tvalid && !m_llr_tready;
    past_beat <= out_beat;
  end

  always_comb begin
    if (rst_n) begin
      a_held: assert (held == held_state);
      a_words_max: assert (dut.ff_words_q <= DM_FIFO_WORDS);
      a_no_overflow: assert (!dut.ff_word_valid_q || dut.ff_words_q < DM_FIFO_WORDS);
      a_no_underflow: assert (!dut.ff_rd_go || dut.ff_words_q != 0);
      a_stage_free: assert (!dut.ff_complete || !dut.ff_word_valid_q);
      a_out_free: assert (!dut.ff_rd_pend_q || !dut.ff_out_valid_q[dut.ff_out_wr_q]);
      a_out_busy: assert (dut.ff_out_busy <= 2);
      a_valid: assert (m_llr_tvalid == (out_words != 0));

      // Helpers for induction: the buffer is a two-entry ring and the RAM
      // pointers are as far apart as the word count says
      a_held_cap: assert (held <= DM_FIFO_CAP);
      a_out_ring: assert (out_words == 1 ?
          dut.ff_out_valid_q[dut.ff_out_rd_q] && dut.ff_out_wr_q != dut.ff_out_rd_q :
          dut.ff_out_wr_q == dut.ff_out_rd_q);
      a_out_beat: assert (out_words != 0 || dut.ff_out_beat_q == 0);
      a_ptr_range: assert (dut.ff_wr_ptr_q < DM_FIFO_WORDS && dut.ff_rd_ptr_q < DM_FIFO_WORDS);
      a_ptr_words: assert (ptr_dist == dut.ff_words_q % DM_FIFO_WORDS);
    end
  end

  always_ff @(posedge clk) begin
    if (past_ok && rst_n) begin
      a_hold: assert (!past_stall || (m_llr_tvalid && out_beat == past_beat));
    end
  end

`ifdef TRACK_BEAT
  // Tracked beat: one input beat chosen by the prover and the beats ahead of it
  logic track_live = 1'b0;
  logic track_seen = 1'b0;
  logic [DM_BEAT_W-1:0] track_beat;
  logic [DM_RSV_W-1:0] track_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_live <= 1'b0;
      track_seen <= 1'b0;
    end else if (!track_live) begin
      if (!track_seen && track_arm && ff_in_valid[track_lane]) begin
        track_live  <= 1'b1;
        track_seen  <= 1'b1;
        track_beat  <= track_lane ? ff_in_beat1 : ff_in_beat0;
        track_ahead <= held - pop + (track_lane && ff_in_valid[0]);
      end
    end else if (pop) begin
      if (track_ahead == 0) track_live <= 1'b0;
      else track_ahead <= track_ahead - 1'b1;
    end
  end

  // Where the tracked beat is: the output buffer, the word being read, the
  // RAM ring, the staged word or the staging register, in that order
  wire [DM_RSV_W-1:0] in_out = 4 * out_words - dut.ff_out_beat_q;
  wire [DM_RSV_W-1:0] in_pend = in_out + 4 * dut.ff_rd_pend_q;
  wire [DM_RSV_W-1:0] in_ram = in_pend + 4 * dut.ff_words_q;
  wire [DM_RSV_W-1:0] in_word = in_ram + 4 * dut.ff_word_valid_q;

  wire [DM_RSV_W-1:0] out_pos = track_ahead + dut.ff_out_beat_q;
  wire [DM_RSV_W-1:0] pend_pos = track_ahead - in_out;
  wire [DM_RSV_W-1:0] ram_pos = track_ahead - in_pend;
  wire [DM_RSV_W-1:0] word_pos = track_ahead - in_ram;
  wire [DM_RSV_W-1:0] stage_pos = track_ahead - in_word;

  wire [DM_FIFO_ADDR_W+1:0] ram_sum = dut.ff_rd_ptr_q + ram_pos[DM_RSV_W-1:2];
  wire [DM_FIFO_ADDR_W-1:0] ram_addr = ram_sum >= DM_FIFO_WORDS ? ram_sum - DM_FIFO_WORDS : ram_sum;
  wire ram_extra = ram_addr >= DM_FIFO_MAIN_WORDS;
  wire [DM_WORD_W-1:0] ram_word = ram_extra ? dut.u_ram_extra.watch_word : dut.u_ram_main.watch_word;
  wire ram_written = ram_extra ? dut.u_ram_extra.watch_written : dut.u_ram_main.watch_written;
  wire [DM_FIFO_ADDR_W-1:0] ram_watch = ram_extra ? DM_FIFO_MAIN_WORDS + dut.u_ram_extra.watch_addr
      : dut.u_ram_main.watch_addr;

  wire [DM_FIFO_ADDR_W-1:0] wr_watch = dut.ff_wr_ptr_q >= DM_FIFO_MAIN_WORDS ?
      DM_FIFO_MAIN_WORDS + dut.u_ram_extra.watch_addr : dut.u_ram_main.watch_addr;

  function automatic [DM_BEAT_W-1:0] beat_of(input [DM_WORD_W-1:0] word, input [1:0] slot);
    beat_of = word[slot*DM_BEAT_W+:DM_BEAT_W];
  endfunction

  // A trace that stores the tracked word elsewhere is covered by another choice
  // of the watched address
  always_comb begin
    if (rst_n && track_live && dut.ff_word_valid_q && track_ahead >= in_ram && track_ahead < in_word) begin
      assume (dut.ff_wr_ptr_q == wr_watch);
    end
  end

  always_comb begin
    if (rst_n && track_live) begin
      a_track_inside: assert (track_ahead < held);
      if (pop && track_ahead == 0) a_track_beat: assert (out_beat == track_beat);

      if (track_ahead < in_out) begin
        a_track_out: assert (beat_of(dut.ff_out_q[dut.ff_out_rd_q ^ out_pos[2]], out_pos[1:0]) == track_beat);
      end else if (track_ahead < in_pend) begin
        a_track_pend: assert (beat_of(dut.ff_ram_rdata, pend_pos[1:0]) == track_beat);
      end else if (track_ahead < in_ram) begin
        a_track_ram: assert (ram_watch == ram_addr && ram_written &&
            beat_of(ram_word, ram_pos[1:0]) == track_beat);
      end else if (track_ahead < in_word) begin
        a_track_word: assert (beat_of(dut.ff_word_q, word_pos[1:0]) == track_beat);
      end else begin
        a_track_stage: assert (dut.ff_stage_q[stage_pos[1:0]] == track_beat);
      end
    end
  end

`endif

endmodule
