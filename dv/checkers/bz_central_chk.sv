// Central build invariants at the ports and between units
module bz_central_chk (
    input logic clk,
    input logic rst_sync_n,
    input logic pready,
    input logic irq,
    input logic s_ant_tready,
    input logic s_chn_tready,
    input logic m_llr_tvalid,
    input logic m_llr_tready,
    input logic [63:0] m_llr_tdata,
    input logic [2:0] m_llr_tid,
    input logic [8:0] m_llr_tuser,
    input logic m_llr_tlast,
    input logic seq_sol_valid,
    input logic sol_e_valid,
    input logic sol_t_valid,
    input logic sol_e_last,
    input logic xf_idft_pop,
    input logic dm_pass_done,
    input logic dm_pass_final,
    input logic [1:0] dm_pass_hdl,
    input logic mf_blk_valid,
    input logic seq_blk_ready
);
  // Solver pipeline depth in subcarriers, 160 cycles at one per four
  localparam int SOL_MAX_INFLIGHT = 40;

  int chk_sol_inflight;
  int chk_idft_held;
  logic [1:0] chk_fin_hdl;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      chk_sol_inflight <= 0;
      chk_idft_held <= 0;
      chk_fin_hdl <= '0;
    end else begin
      chk_sol_inflight <= chk_sol_inflight + int'(seq_sol_valid) - int'(sol_e_valid);
      chk_idft_held <= chk_idft_held + int'(sol_e_valid) - int'(xf_idft_pop);
      if (dm_pass_done && dm_pass_final) begin
        chk_fin_hdl <= chk_fin_hdl + 2'd1;
      end
    end
  end

  // Ports stay closed until the edge after the internal reset releases
  logic live_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  a_reset_closed :
  assert property (@(posedge clk) !live_q |->
                   !pready && !s_ant_tready && !s_chn_tready && !m_llr_tvalid && !irq)
  else $error("port open between edges A and R");

  // LLR stream holds under backpressure
  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid &&
                   $stable(m_llr_tdata) && $stable(m_llr_tid) && $stable(m_llr_tuser) &&
                   $stable(m_llr_tlast))
  else $error("LLR beat changed while stalled");

  // Solver in order and never stalled, IDFT input buffer within its depth
  a_sol_inflight :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   chk_sol_inflight >= 0 && chk_sol_inflight <= SOL_MAX_INFLIGHT)
  else $error("solver holds %0d subcarriers", chk_sol_inflight);
  a_t_with_last :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   sol_t_valid |-> sol_e_valid && sol_e_last)
  else $error("gamma sums without the pass's last correction");
  a_idft_depth :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   chk_idft_held >= 0 && chk_idft_held <= 64)
  else $error("IDFT input buffer holds %0d subcarriers", chk_idft_held);

  // Blocks finish in arrival order
  a_final_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   dm_pass_done && dm_pass_final |-> dm_pass_hdl == chk_fin_hdl)
  else $error("final pass of handle %0d left the demapper out of order", dm_pass_hdl);
  a_blk_ctx :
  assert property (@(posedge clk) disable iff (!rst_sync_n) mf_blk_valid |-> seq_blk_ready)
  else $error("block handed over with no free context");

endmodule

bind bz_central_top bz_central_chk u_bz_central_chk (.*);
