// Test plan cover points of the central build

module bz_cover_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rst_sync_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic         pready,
    input logic         pslverr,
    input logic         s_ant_tvalid,
    input logic         s_ant_tready,
    input logic         s_chn_tvalid,
    input logic         s_chn_tready,
    input logic         m_llr_tvalid,
    input logic         m_llr_tready,
    input logic         chan_ld_done,
    input logic         chan_ld_erased,
    input logic         chan_ev_chan_err,
    input logic         mf_ev_ant_err,
    input logic [  7:0] sol_ev_pivot,
    input logic [ 31:0] dm_ev_sat,
    input logic         mf_blk_valid,
    input logic         seq_blk_ready,
    input logic [ 70:0] mf_blk_ctx,
    input logic         seq_rt_done,
    input logic         seq_sol_valid,
    input logic         seq_sol_first,
    input logic         seq_sol_last,
    input logic [  6:0] seq_sol_pt,
    input logic         xf_idft_pop,
    input logic         xf_i_valid,
    input logic         dm_i_ready,
    input logic [  6:0] xf_i_pt,
    input logic         xf_i_first,
    input logic         xf_i_last,
    input logic [ 63:0] seq_ctx_mod,
    input logic [ 31:0] seq_ctx_mask,
    input logic         dm_pass_done,
    input logic         dm_pass_final
);

  `include "bz_defs.vh"

  // Field positions of bz_defs.vh
  localparam int PtHdlLsb = 0;
  localparam int PtNcodeLsb = 2;
  localparam int PtFinalBit = 4;
  localparam int PtPass1Bit = 5;
  localparam int PtEraseBit = 6;
  localparam int DescPassLsb = 11;
  localparam int DescMaskLsb = 18;
  localparam int CtxEraseBit = 67;
  localparam int CtxNcodeLsb = BZ_C_DESC_LSB + BZ_D_NCODE_LSB;
  localparam logic [11:0] AddrDescPush = 12'h020;
  localparam int IdftDepth = 64;
  localparam int QueueDepth = 4;
  localparam int FreezeCycles = 64;
  localparam int SolverIdleCycles = 8;

  // Frame at the IDFT output
  wire [1:0] frame_hdl = xf_i_pt[PtHdlLsb+:2];
  wire [1:0] frame_ncode = xf_i_pt[PtNcodeLsb+:2];
  wire frame_start = xf_i_valid && dm_i_ready && xf_i_first;
  wire frame_final = xf_i_pt[PtFinalBit] && !xf_i_pt[PtEraseBit];
  wire final_start = frame_start && frame_final;
  wire [7:0] frame_mask = seq_ctx_mask[8*frame_hdl+:8];
  wire [15:0] frame_mod = seq_ctx_mod[16*frame_hdl+:16];

  function automatic logic frame_has_mod(input logic [15:0] mods, input logic [7:0] mask,
                                         input logic [1:0] code);
    frame_has_mod = 1'b0;
    for (int u = 0; u < 8; u++) if (mask[u] && mods[2*u+:2] == code) frame_has_mod = 1'b1;
  endfunction

  // Passes per handle, counted at the solver input
  logic [2:0] pass_count[4];
  wire [1:0] sol_hdl = seq_sol_pt[PtHdlLsb+:2];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int h = 0; h < 4; h++) pass_count[h] <= '0;
    end else if (seq_sol_valid && seq_sol_first) begin
      pass_count[sol_hdl] <= seq_sol_pt[PtPass1Bit] ? 3'd1 : pass_count[sol_hdl] + 3'd1;
    end
  end

  wire [2:0] final_pass_number =
      !(seq_sol_valid && seq_sol_first && seq_sol_pt[PtFinalBit] && !seq_sol_pt[PtEraseBit]) ? 3'd0 :
      seq_sol_pt[PtPass1Bit] ? 3'd1 : pass_count[sol_hdl] + 3'd1;

  // Subcarriers issued to the solver and not yet popped from the IDFT buffer
  int idft_level;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) idft_level <= 0;
    else idft_level <= idft_level + int'(seq_sol_valid) - int'(xf_idft_pop);
  end

  // Live contexts, from block hand-over to the final pass leaving the demapper
  int live_contexts;
  wire block_taken = mf_blk_valid && seq_blk_ready;
  wire context_freed = dm_pass_done && dm_pass_final;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) live_contexts <= 0;
    else live_contexts <= live_contexts + int'(block_taken) - int'(context_freed);
  end

  // Blocks iterating, from the first subcarrier of pass 1 at the solver to
  // the last one of the final pass, with the N code of each
  logic [3:0] block_live;
  logic [3:0] block_final_issued;
  logic [1:0] block_ncode[4];
  wire sol_start = seq_sol_valid && seq_sol_first && !seq_sol_pt[PtEraseBit];
  wire sol_end = seq_sol_valid && seq_sol_last && !seq_sol_pt[PtEraseBit];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      block_live <= '0;
      block_final_issued <= '0;
      for (int h = 0; h < 4; h++) block_ncode[h] <= '0;
    end else begin
      if (sol_start && seq_sol_pt[PtPass1Bit]) begin
        block_live[sol_hdl] <= 1'b1;
        block_final_issued[sol_hdl] <= 1'b0;
        block_ncode[sol_hdl] <= seq_sol_pt[PtNcodeLsb+:2];
      end
      if (sol_start && seq_sol_pt[PtFinalBit]) block_final_issued[sol_hdl] <= 1'b1;
      if (sol_end && seq_sol_pt[PtFinalBit]) block_live[sol_hdl] <= 1'b0;
    end
  end

  // N codes of the blocks handed over and waiting for their first pass, in
  // hand-over order. First passes issue in block order.
  logic [1:0] waiting_ncode[8];
  int waiting_count;
  wire first_pass_issued = seq_sol_valid && seq_sol_first &&
      (seq_sol_pt[PtPass1Bit] || seq_sol_pt[PtEraseBit]);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      waiting_count <= 0;
      for (int i = 0; i < 8; i++) waiting_ncode[i] <= '0;
    end else begin
      if (first_pass_issued && waiting_count > 0) begin
        for (int i = 0; i < 7; i++) waiting_ncode[i] <= waiting_ncode[i+1];
        if (block_taken) waiting_ncode[waiting_count-1] <= mf_blk_ctx[CtxNcodeLsb+:2];
        waiting_count <= waiting_count - 1 + int'(block_taken);
      end else if (block_taken && waiting_count < 8) begin
        waiting_ncode[waiting_count] <= mf_blk_ctx[CtxNcodeLsb+:2];
        waiting_count <= waiting_count + 1;
      end
    end
  end

  // An older block of a larger N that has not issued its final pass
  logic larger_final_pending;

  always_comb begin
    larger_final_pending = 1'b0;
    for (int h = 0; h < 4; h++)
    if (block_live[h] && !block_final_issued[h] && waiting_count > 0 &&
        block_ncode[h] > waiting_ncode[0])
      larger_final_pending = 1'b1;
  end

  int solver_idle;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) solver_idle <= 0;
    else if (seq_sol_valid) solver_idle <= 0;
    else if (solver_idle < SolverIdleCycles) solver_idle <= solver_idle + 1;
  end

  // Queued descriptors, from an accepted push to the retire of its slot
  int queue_level;
  wire push_access = psel && penable && pready && pwrite && paddr == AddrDescPush;
  wire push_accepted = push_access && !pslverr;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) queue_level <= 0;
    else queue_level <= queue_level + int'(push_accepted) - int'(seq_rt_done);
  end

  // Mid-frame stall at the demapper input
  int freeze_cycles;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) freeze_cycles <= 0;
    else if (xf_i_valid && !xf_i_first && !dm_i_ready) freeze_cycles <= freeze_cycles + 1;
    else freeze_cycles <= 0;
  end

  // N of the previous frame, for the drain gap
  logic [1:0] last_ncode;
  logic last_ncode_valid;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      last_ncode <= '0;
      last_ncode_valid <= 1'b0;
    end else if (frame_start) begin
      last_ncode <= frame_ncode;
      last_ncode_valid <= 1'b1;
    end
  end

  // Traffic state of the previous cycle. It has no reset because it must
  // still hold the state from before the reset in the cycle that the reset
  // starts.
  logic busy_before;
  logic rst_before;

  always_ff @(posedge clk) begin
    busy_before <= rst_sync_n && (live_contexts != 0 || queue_level != 0);
    rst_before <= rst_n;
  end

  // Every N with every modulation on a final pass. The points are written out
  // because the simulator merges the cover points of generate loops.
  c_final_n64_qpsk :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd0 &&
    frame_has_mod(frame_mod, frame_mask, 2'd0));
  c_final_n64_16qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd0 &&
    frame_has_mod(frame_mod, frame_mask, 2'd1));
  c_final_n64_64qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd0 &&
    frame_has_mod(frame_mod, frame_mask, 2'd2));
  c_final_n64_256qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd0 &&
    frame_has_mod(frame_mod, frame_mask, 2'd3));
  c_final_n128_qpsk :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd1 &&
    frame_has_mod(frame_mod, frame_mask, 2'd0));
  c_final_n128_16qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd1 &&
    frame_has_mod(frame_mod, frame_mask, 2'd1));
  c_final_n128_64qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd1 &&
    frame_has_mod(frame_mod, frame_mask, 2'd2));
  c_final_n128_256qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd1 &&
    frame_has_mod(frame_mod, frame_mask, 2'd3));
  c_final_n256_qpsk :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd2 &&
    frame_has_mod(frame_mod, frame_mask, 2'd0));
  c_final_n256_16qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd2 &&
    frame_has_mod(frame_mod, frame_mask, 2'd1));
  c_final_n256_64qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd2 &&
    frame_has_mod(frame_mod, frame_mask, 2'd2));
  c_final_n256_256qam :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_start && frame_ncode == 2'd2 &&
    frame_has_mod(frame_mod, frame_mask, 2'd3));

  // Passes 1 to 4
  c_final_pass1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_pass_number == 3'd1);
  c_final_pass2 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_pass_number == 3'd2);
  c_final_pass3 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_pass_number == 3'd3);
  c_final_pass4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) final_pass_number == 3'd4);

  // Blocks and slots
  c_erased_block :
  cover property (@(posedge clk) disable iff (!rst_sync_n) block_taken && mf_blk_ctx[CtxEraseBit]);
  c_mask_zero :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    block_taken && !mf_blk_ctx[CtxEraseBit] && mf_blk_ctx[DescMaskLsb+:8] == 8'h00);
  c_erased_slot :
  cover property (@(posedge clk) disable iff (!rst_sync_n) chan_ld_done && chan_ld_erased);
  c_n_change :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    frame_start && last_ncode_valid && frame_ncode != last_ncode);

  // Three blocks iterating, and a block of a smaller N waiting behind the
  // final pass of an older one while the solver idles
  c_three_iterating :
  cover property (@(posedge clk) disable iff (!rst_sync_n) $countones(block_live) == 3);
  c_n_switch_wait :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    larger_final_pending && solver_idle == SolverIdleCycles);

  // Backpressure and buffer limits
  c_llr_stall_final :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    m_llr_tvalid && !m_llr_tready && xf_i_valid && frame_final);
  c_pass_frozen :
  cover property (@(posedge clk) disable iff (!rst_sync_n) freeze_cycles == FreezeCycles);
  c_idft_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) idft_level == IdftDepth);
  c_contexts_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) live_contexts == 4);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) queue_level == QueueDepth);
  c_push_when_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    push_access && pslverr && queue_level == QueueDepth);
  c_ant_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n) s_ant_tvalid && !s_ant_tready);
  c_chn_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n) s_chn_tvalid && !s_chn_tready);

  // Error classes
  c_err_desc :
  cover property (@(posedge clk) disable iff (!rst_sync_n) push_access && pslverr);
  c_err_addr :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    psel && penable && pready && pslverr && paddr != AddrDescPush);
  c_err_ant :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mf_ev_ant_err);
  c_err_chan :
  cover property (@(posedge clk) disable iff (!rst_sync_n) chan_ev_chan_err);
  c_pivot_clamp :
  cover property (@(posedge clk) disable iff (!rst_sync_n) sol_ev_pivot != 8'h00);
  c_llr_sat :
  cover property (@(posedge clk) disable iff (!rst_sync_n) dm_ev_sat != 32'h0);

  // Resets
  c_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && rst_before && busy_before);
  c_apb_after_reset :
  cover property (@(posedge clk) rst_n && !rst_before && psel);

endmodule

bind bz_central_top bz_cover_chk u_bz_cover_chk (.*);
