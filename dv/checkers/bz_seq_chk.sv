// Sequencer invariants
module bz_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_zb_free,
    input logic mf_zb_take,
    input logic mf_z_wr_en,
    input logic [1:0] mf_z_wr_buf,
    input logic seq_blk_ready,
    input logic mf_blk_valid,
    input logic seq_g_rd_en,
    input logic seq_sol_valid,
    input logic [6:0] seq_sol_pt,
    input logic seq_sol_first,
    input logic xf_idft_pop,
    input logic xf_xb_wr_en,
    input logic [1:0] xf_xb_hdl,
    input logic [7:0] xf_xb_addr,
    input logic dm_sb_rd_en,
    input logic [1:0] dm_sb_rd_hdl,
    input logic dm_sb_rd_bank,
    input logic dm_sb_wr_en,
    input logic [1:0] dm_sb_wr_hdl,
    input logic dm_sb_wr_bank,
    input logic dm_pass_done,
    input logic [1:0] dm_pass_hdl,
    input logic dm_pass_final,
    input logic sol_t_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the handle of the pass tag is checked here
    input logic [6:0] sol_t_pt,
    // verilator lint_on UNUSEDSIGNAL
    input logic [3:0] seq_zb_free_q,
    input logic [1:0] seq_slot_free_q,
    input logic [2:0] seq_sb_free_q,
    input logic [3:0] seq_ctx_valid_q,
    input logic [3:0] seq_ctx_slot_q,
    input logic seq_xb_wr_slot,
    input logic seq_rd_valid_s1,
    input logic [7:0] seq_rd_k_s1,
    input logic [1:0] seq_rd_zb_s1,
    input logic seq_rd_slot_s1,
    input logic [6:0] seq_rd_pt_s1,
    input logic seq_sel_go,
    input logic seq_sel_pass1,
    input logic [1:0] seq_sel_hdl,
    input logic seq_slot_pick,
    input logic [1:0] seq_sb_pick,
    input logic [1:0] seq_zb_idx,
    input logic seq_rd_last_s1,
    input logic [1:0] mf_blk_zbuf,
    input logic seq_rel,
    input logic [1:0] seq_rel_hdl,
    input logic seq_gm_done,
    input logic [1:0] seq_gm_done_hdl,
    input logic [1:0] seq_alloc_ptr_q,
    input logic [2:0] seq_ctx_pass_q[4],
    input logic [2:0] seq_ctx_dm_q[4]
);
  localparam int PT_FINAL = 4;
  localparam int PT_PASS1 = 5;
  localparam int PT_ERASE = 6;

  // Shadow of which xbar words were written and not yet read
  logic [255:0] chk_xb_live[2];
  int chk_credit;
  logic [1:0] chk_fin_exp;
  // Shadow ownership of z buffers, iteration slots and sbar buffers
  logic [3:0] chk_zb_busy;
  logic [1:0] chk_slot_busy;
  logic [2:0] chk_sb_busy;
  logic [1:0] chk_zb_of[4];
  logic chk_slot_of[4];
  logic [1:0] chk_sb_of[4];
  logic chk_last_read;
  logic [1:0] chk_last_hdl;

  assign chk_last_read = seq_rd_valid_s1 && seq_rd_last_s1 && seq_rd_pt_s1[PT_FINAL];
  assign chk_last_hdl = seq_rd_pt_s1[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_zb_busy <= '0;
      chk_slot_busy <= '0;
      chk_sb_busy <= '0;
    end else begin
      if (chk_last_read) begin
        chk_slot_busy[chk_slot_of[chk_last_hdl]] <= 1'b0;
        if (!seq_rd_pt_s1[PT_ERASE]) begin
          chk_zb_busy[chk_zb_of[chk_last_hdl]] <= 1'b0;
        end
      end
      if (dm_pass_done && dm_pass_final) begin
        chk_sb_busy[chk_sb_of[dm_pass_hdl]] <= 1'b0;
      end
      if (mf_zb_take) begin
        chk_zb_busy[seq_zb_idx] <= 1'b1;
      end
      if (seq_sel_go && seq_sel_pass1) begin
        chk_slot_busy[seq_slot_pick] <= 1'b1;
        chk_sb_busy[seq_sb_pick] <= 1'b1;
        chk_slot_of[seq_sel_hdl] <= seq_slot_pick;
        chk_sb_of[seq_sel_hdl] <= seq_sb_pick;
      end
      if (mf_blk_valid) begin
        chk_zb_of[seq_alloc_ptr_q] <= mf_blk_zbuf;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_xb_live[0] <= '0;
      chk_xb_live[1] <= '0;
      chk_credit <= 0;
      chk_fin_exp <= '0;
    end else begin
      if (xf_xb_wr_en) begin
        chk_xb_live[seq_xb_wr_slot][xf_xb_addr] <= 1'b1;
      end
      if (seq_rd_valid_s1 && !seq_rd_pt_s1[PT_PASS1]) begin
        chk_xb_live[seq_rd_slot_s1][seq_rd_k_s1] <= 1'b0;
      end
      chk_credit <= chk_credit + int'(seq_sol_valid) - int'(xf_idft_pop);
      if (seq_sol_valid && seq_sol_first && seq_sol_pt[PT_FINAL]) begin
        chk_fin_exp <= chk_fin_exp + 2'd1;
      end
    end
  end

  // Issue rate and read alignment
  a_issue_gap :
  assert property (seq_sol_valid |=> !seq_sol_valid [* 3])
  else $error("solver issue closer than four cycles");
  a_g_before_sol :
  assert property (seq_g_rd_en |=> seq_sol_valid)
  else $error("G read not followed by the solver input");
  a_sol_after_g :
  assert property (seq_sol_valid |-> $past(seq_g_rd_en))
  else $error("solver input without the G read one cycle before");

  // IDFT credit
  a_credit_max :
  assert property (chk_credit <= 64)
  else $error("more than 64 subcarriers issued and not popped");
  a_credit_min :
  assert property (chk_credit >= 0)
  else $error("IDFT pop without an issued subcarrier");

  // xbar: read only what the DFT wrote, and never overwrite an unread word
  a_xb_read_written :
  assert property (seq_rd_valid_s1 && !seq_rd_pt_s1[PT_PASS1] |->
                   chk_xb_live[seq_rd_slot_s1][seq_rd_k_s1])
  else $error("solver read xbar %0d of slot %0d before the DFT wrote it", seq_rd_k_s1,
              seq_rd_slot_s1);
  a_xb_no_overwrite :
  assert property (xf_xb_wr_en |-> !chk_xb_live[seq_xb_wr_slot][xf_xb_addr])
  else $error("DFT overwrote unread xbar %0d", xf_xb_addr);
  a_xb_owner :
  assert property (xf_xb_wr_en |-> seq_ctx_valid_q[xf_xb_hdl] && !seq_slot_free_q[seq_xb_wr_slot])
  else $error("xbar write to a slot no live block owns");

  // Contexts and z buffers
  a_ctx_free :
  assert property (mf_blk_valid |-> seq_blk_ready && !seq_ctx_valid_q[seq_alloc_ptr_q])
  else $error("block context overwritten while live");
  a_zb_take :
  assert property (mf_zb_take |-> seq_zb_free)
  else $error("z buffer taken while none is free");
  a_zb_write_owned :
  assert property (mf_z_wr_en |-> !seq_zb_free_q[mf_z_wr_buf])
  else $error("z write to a free buffer");
  a_zb_read_owned :
  assert property (seq_rd_valid_s1 && !seq_rd_pt_s1[PT_ERASE] |-> !seq_zb_free_q[seq_rd_zb_s1])
  else $error("z read of a free buffer");
  a_zb_one_access :
  assert property (seq_rd_valid_s1 && !seq_rd_pt_s1[PT_ERASE] && mf_z_wr_en |->
                   mf_z_wr_buf != seq_rd_zb_s1)
  else $error("z buffer read and written in one cycle");

  // A buffer goes to a new owner only after its last owner let it go
  a_zb_exclusive :
  assert property (mf_zb_take |-> !chk_zb_busy[seq_zb_idx])
  else $error("z buffer %0d handed out while still held", seq_zb_idx);
  a_slot_exclusive :
  assert property (seq_sel_go && seq_sel_pass1 |-> !chk_slot_busy[seq_slot_pick])
  else $error("iteration slot %0d handed out while still held", seq_slot_pick);
  a_sb_exclusive :
  assert property (seq_sel_go && seq_sel_pass1 |-> !chk_sb_busy[seq_sb_pick])
  else $error("sbar buffer %0d handed out while still held", seq_sb_pick);

  // sbar: a live owner and one access per bank
  a_sb_wr_owner :
  assert property (dm_sb_wr_en |-> seq_ctx_valid_q[dm_sb_wr_hdl])
  else $error("sbar write for a free context");
  a_sb_rd_owner :
  assert property (dm_sb_rd_en |-> seq_ctx_valid_q[dm_sb_rd_hdl])
  else $error("sbar read for a free context");
  a_sb_bank :
  assert property (dm_sb_rd_en && dm_sb_wr_en && dm_sb_rd_hdl == dm_sb_wr_hdl |->
                   dm_sb_rd_bank != dm_sb_wr_bank)
  else $error("sbar bank read and written in one cycle");

  // Releases only of owned state
  a_slot_release :
  assert property (seq_rel |-> seq_ctx_valid_q[seq_rel_hdl] &&
                   !seq_slot_free_q[seq_ctx_slot_q[seq_rel_hdl]])
  else $error("final pass released a slot it does not hold");
  a_zb_release :
  assert property (seq_rel && !seq_rd_pt_s1[PT_ERASE] |-> !seq_zb_free_q[seq_rd_zb_s1])
  else $error("final pass released a free z buffer");
  a_t_live :
  assert property (sol_t_valid |-> seq_ctx_valid_q[sol_t_pt[1:0]])
  else $error("solver sums for a free context");
  a_sb_release :
  assert property (dm_pass_done && dm_pass_final |-> !seq_sb_free_q[chk_sb_of[dm_pass_hdl]])
  else $error("final pass done for a context without an sbar buffer");
  a_ctx_release :
  assert property (dm_pass_done |-> seq_ctx_valid_q[dm_pass_hdl])
  else $error("pass done for a free context");

  // Final passes in block order, which is the handle ring order
  a_final_order :
  assert property (seq_sol_valid && seq_sol_first && seq_sol_pt[PT_FINAL] |->
                   seq_sol_pt[1:0] == chk_fin_exp)
  else $error("final pass of handle %0d issued out of block order", seq_sol_pt[1:0]);

  // IG and B of a pass complete only once the demapper has left the pass before
  a_scalar_live :
  assert property (seq_gm_done |-> seq_ctx_valid_q[seq_gm_done_hdl] &&
                   seq_ctx_dm_q[seq_gm_done_hdl] == seq_ctx_pass_q[seq_gm_done_hdl])
  else $error("scalars of handle %0d replaced while the demapper still uses them",
              seq_gm_done_hdl);

endmodule

bind bz_seq bz_seq_chk u_bz_seq_chk (.*);

