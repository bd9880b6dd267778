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
    input logic [70:0] mf_blk_ctx,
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
    input logic [7:0] dm_sb_rd_addr,
    input logic dm_sb_wr_en,
    input logic [1:0] dm_sb_wr_hdl,
    input logic dm_sb_wr_bank,
    input logic [7:0] dm_sb_wr_addr,
    input logic dm_pass_done,
    input logic [1:0] dm_pass_hdl,
    input logic dm_pass_final,
    input logic sol_t_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the handle of the pass tag is checked here
    input logic [6:0] sol_t_pt,
    // verilator lint_on UNUSEDSIGNAL
    input logic [3:0] seq_zb_free_q,
    input logic [7:0] seq_slot_busy,
    input logic [11:0] seq_sb_busy,
    input logic [3:0] seq_ctx_valid_q,
    input logic [2:0] seq_ctx_slot_q[4],
    input logic [3:0] seq_ctx_sb_q[4],
    input logic seq_xb_wr_buf,
    input logic [7:0] seq_xb_wr_addr,
    input logic [7:0] seq_xb_rd_addr,
    input logic [3:0] seq_sb_rd_id,
    input logic [3:0] seq_sb_wr_id,
    input logic [7:0] seq_sb_rd_addr,
    input logic [7:0] seq_sb_wr_addr,
    input logic seq_rd_valid_s1,
    input logic [7:0] seq_rd_k_s1,
    input logic [1:0] seq_rd_zb_s1,
    input logic [2:0] seq_rd_slot_s1,
    input logic [6:0] seq_rd_pt_s1,
    input logic seq_sel_go,
    input logic seq_sel_pass1,
    input logic [1:0] seq_sel_hdl,
    input logic [1:0] seq_sel_ncode,
    input logic [2:0] seq_slot_pick,
    input logic [3:0] seq_sb_pick,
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
  localparam int PT_NCODE = 2;
  localparam int PT_FINAL = 4;
  localparam int PT_PASS1 = 5;
  localparam int PT_ERASE = 6;
  localparam int C_NCODE = 0;
  localparam int C_PASS = 11;
  localparam int C_ERASE = 67;

  // Parts of a physical buffer and where a part sits in it
  function automatic int nparts(logic [1:0] ncode);
    return ncode == 2'd0 ? 4 : ncode == 2'd1 ? 2 : 1;
  endfunction

  function automatic logic [7:0] phys_addr(logic [7:0] k, logic [1:0] part, logic [1:0] ncode);
    int bits;
    bits = 6 + int'(ncode);
    return 8'((int'(part) << bits) + (int'(k) & ((1 << bits) - 1)));
  endfunction

  // Shadow of which xbar words were written and not yet read, by physical address
  logic [255:0] chk_xb_live[2];
  int chk_credit;
  logic [1:0] chk_fin_exp;
  // Shadow ownership of z buffers, iteration slots and sbar buffers
  logic [3:0] chk_zb_busy;
  logic [3:0] chk_slot_held;
  logic [3:0] chk_sb_held;
  logic [1:0] chk_zb_of[4];
  logic [2:0] chk_slot_of[4];
  logic [3:0] chk_sb_of[4];
  logic chk_last_read;
  logic [1:0] chk_last_hdl;
  // Shadow of the blocks in flight: age, N, and passes seen at the solver
  logic [3:0] chk_live;
  int chk_seen[4];
  int chk_npass[4];
  int chk_blk_no[4];
  logic [1:0] chk_ncode[4];
  int chk_alloc_count;

  assign chk_last_read = seq_rd_valid_s1 && seq_rd_last_s1 && seq_rd_pt_s1[PT_FINAL];
  assign chk_last_hdl = seq_rd_pt_s1[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_zb_busy <= '0;
      chk_slot_held <= '0;
      chk_sb_held <= '0;
      chk_live <= '0;
      chk_alloc_count <= 0;
    end else begin
      if (chk_last_read) begin
        chk_slot_held[chk_last_hdl] <= 1'b0;
        if (!seq_rd_pt_s1[PT_ERASE]) begin
          chk_zb_busy[chk_zb_of[chk_last_hdl]] <= 1'b0;
        end
      end
      if (dm_pass_done && dm_pass_final) begin
        chk_sb_held[dm_pass_hdl] <= 1'b0;
        chk_live[dm_pass_hdl] <= 1'b0;
      end
      if (mf_zb_take) begin
        chk_zb_busy[seq_zb_idx] <= 1'b1;
      end
      if (seq_sel_go && seq_sel_pass1) begin
        chk_slot_held[seq_sel_hdl] <= 1'b1;
        chk_sb_held[seq_sel_hdl] <= 1'b1;
        chk_slot_of[seq_sel_hdl] <= seq_slot_pick;
        chk_sb_of[seq_sel_hdl] <= seq_sb_pick;
      end
      if (seq_sol_valid && seq_sol_first) begin
        chk_seen[seq_sol_pt[1:0]] <= chk_seen[seq_sol_pt[1:0]] + 1;
      end
      if (mf_blk_valid) begin
        chk_zb_of[seq_alloc_ptr_q] <= mf_blk_zbuf;
        chk_live[seq_alloc_ptr_q] <= 1'b1;
        chk_seen[seq_alloc_ptr_q] <= 0;
        chk_npass[seq_alloc_ptr_q] <= (mf_blk_ctx[C_ERASE] || mf_blk_ctx[C_PASS+:3] == 3'd0) ? 1 :
            int'(mf_blk_ctx[C_PASS+:3]);
        chk_blk_no[seq_alloc_ptr_q] <= chk_alloc_count;
        chk_ncode[seq_alloc_ptr_q] <= mf_blk_ctx[C_NCODE+:2];
        chk_alloc_count <= chk_alloc_count + 1;
      end
    end
  end

  // Counts of held buffers, a pick's conflicts and a pass that should wait
  int chk_nslot;
  logic chk_slot_clash;
  logic chk_sb_clash;
  logic chk_switch_wait;
  wire [1:0] sol_hdl = seq_sol_pt[1:0];

  always_comb begin
    chk_nslot = 0;
    chk_slot_clash = 1'b0;
    chk_sb_clash = 1'b0;
    chk_switch_wait = 1'b0;
    for (int h = 0; h < 4; h++) begin
      chk_nslot += int'(chk_slot_held[h]);
      if (chk_slot_held[h] && chk_slot_of[h][2] == seq_slot_pick[2] &&
          (chk_slot_of[h][1:0] == seq_slot_pick[1:0] || chk_ncode[h] != seq_sel_ncode))
        chk_slot_clash = 1'b1;
      if (chk_sb_held[h] && chk_sb_of[h][3:2] == seq_sb_pick[3:2] &&
          (chk_sb_of[h][1:0] == seq_sb_pick[1:0] || chk_ncode[h] != seq_sel_ncode))
        chk_sb_clash = 1'b1;
      if (chk_live[h] && chk_live[sol_hdl] && chk_blk_no[h] < chk_blk_no[sol_hdl] &&
          chk_ncode[h] > chk_ncode[sol_hdl] && chk_seen[h] + 1 < chk_npass[h])
        chk_switch_wait = 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire xb_wr_phys = chk_slot_of[xf_xb_hdl][2];
  wire [7:0] xb_wr_exp = phys_addr(xf_xb_addr, chk_slot_of[xf_xb_hdl][1:0], chk_ncode[xf_xb_hdl]);
  wire [1:0] rd_hdl_s1 = seq_rd_pt_s1[1:0];
  wire [7:0] xb_rd_exp = phys_addr(seq_rd_k_s1, chk_slot_of[rd_hdl_s1][1:0],
                                   chk_ncode[rd_hdl_s1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_xb_live[0] <= '0;
      chk_xb_live[1] <= '0;
      chk_credit <= 0;
      chk_fin_exp <= '0;
    end else begin
      if (xf_xb_wr_en) begin
        chk_xb_live[xb_wr_phys][xb_wr_exp] <= 1'b1;
      end
      if (seq_rd_valid_s1 && !seq_rd_pt_s1[PT_PASS1]) begin
        chk_xb_live[chk_slot_of[rd_hdl_s1][2]][xb_rd_exp] <= 1'b0;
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

  // xbar: each block's part in its own place, read only what the DFT wrote, and
  // no unread word overwritten
  a_xb_wr_map :
  assert property (xf_xb_wr_en |-> seq_xb_wr_buf == xb_wr_phys && seq_xb_wr_addr == xb_wr_exp)
  else $error("xbar write of handle %0d to buffer %0d address %0d", xf_xb_hdl, seq_xb_wr_buf,
              seq_xb_wr_addr);
  a_xb_rd_map :
  assert property (seq_rd_valid_s1 && !seq_rd_pt_s1[PT_PASS1] |->
                   seq_rd_slot_s1 == chk_slot_of[rd_hdl_s1] && seq_xb_rd_addr == xb_rd_exp)
  else $error("xbar read of handle %0d from slot %0d address %0d", rd_hdl_s1, seq_rd_slot_s1,
              seq_xb_rd_addr);
  a_xb_read_written :
  assert property (seq_rd_valid_s1 && !seq_rd_pt_s1[PT_PASS1] |->
                   chk_xb_live[chk_slot_of[rd_hdl_s1][2]][xb_rd_exp])
  else $error("solver read xbar %0d of slot %0d before the DFT wrote it", seq_rd_k_s1,
              seq_rd_slot_s1);
  a_xb_no_overwrite :
  assert property (xf_xb_wr_en |-> !chk_xb_live[xb_wr_phys][xb_wr_exp])
  else $error("DFT overwrote unread xbar %0d", xf_xb_addr);
  a_xb_owner :
  assert property (xf_xb_wr_en |-> seq_ctx_valid_q[xf_xb_hdl] && chk_slot_held[xf_xb_hdl])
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

  // A buffer part goes to a new owner only after its last owner let it go, and a
  // physical buffer holds parts of one N at a time
  a_zb_exclusive :
  assert property (mf_zb_take |-> !chk_zb_busy[seq_zb_idx])
  else $error("z buffer %0d handed out while still held", seq_zb_idx);
  a_slot_exclusive :
  assert property (seq_sel_go && seq_sel_pass1 |-> !chk_slot_clash &&
                   int'(seq_slot_pick[1:0]) < nparts(seq_sel_ncode))
  else $error("iteration slot %0d handed out while it or another N holds its buffer",
              seq_slot_pick);
  a_sb_exclusive :
  assert property (seq_sel_go && seq_sel_pass1 |-> !chk_sb_clash && seq_sb_pick[3:2] < 2'd3 &&
                   int'(seq_sb_pick[1:0]) < nparts(seq_sel_ncode))
  else $error("sbar buffer %0d handed out while it or another N holds its buffer", seq_sb_pick);
  a_slot_pool :
  assert property (seq_sel_go && seq_sel_pass1 |-> !seq_slot_busy[4*seq_slot_pick[2]+seq_slot_pick[1:0]])
  else $error("iteration slot %0d taken from the pool while busy", seq_slot_pick);
  a_sb_pool :
  assert property (seq_sel_go && seq_sel_pass1 |-> !seq_sb_busy[4*seq_sb_pick[3:2]+seq_sb_pick[1:0]])
  else $error("sbar buffer %0d taken from the pool while busy", seq_sb_pick);

  // sbar: a live owner, its own part, and one access per one-port bank
  a_sb_wr_owner :
  assert property (dm_sb_wr_en |-> seq_ctx_valid_q[dm_sb_wr_hdl] && chk_sb_held[dm_sb_wr_hdl])
  else $error("sbar write for a free context");
  a_sb_rd_owner :
  assert property (dm_sb_rd_en |-> seq_ctx_valid_q[dm_sb_rd_hdl] && chk_sb_held[dm_sb_rd_hdl])
  else $error("sbar read for a free context");
  a_sb_wr_map :
  assert property (dm_sb_wr_en |-> seq_sb_wr_id == chk_sb_of[dm_sb_wr_hdl] && seq_sb_wr_addr ==
                   phys_addr(dm_sb_wr_addr, chk_sb_of[dm_sb_wr_hdl][1:0], chk_ncode[dm_sb_wr_hdl]))
  else $error("sbar write of handle %0d outside its part", dm_sb_wr_hdl);
  a_sb_rd_map :
  assert property (dm_sb_rd_en |-> seq_sb_rd_id == chk_sb_of[dm_sb_rd_hdl] && seq_sb_rd_addr ==
                   phys_addr(dm_sb_rd_addr, chk_sb_of[dm_sb_rd_hdl][1:0], chk_ncode[dm_sb_rd_hdl]))
  else $error("sbar read of handle %0d outside its part", dm_sb_rd_hdl);
  a_sb_bank :
  assert property (dm_sb_rd_en && dm_sb_wr_en |-> dm_sb_rd_bank != dm_sb_wr_bank)
  else $error("sbar bank %0d read and written in one cycle", dm_sb_rd_bank);
  a_sb_one_access :
  assert property (dm_sb_rd_en && dm_sb_wr_en |->
                   {seq_sb_rd_id[3:2], dm_sb_rd_bank} != {seq_sb_wr_id[3:2], dm_sb_wr_bank})
  else $error("one-port sbar bank %0d of buffer %0d read and written in one cycle", dm_sb_rd_bank,
              seq_sb_rd_id[3:2]);

  // Releases only of owned state
  a_slot_release :
  assert property (seq_rel |-> seq_ctx_valid_q[seq_rel_hdl] && chk_slot_held[seq_rel_hdl] &&
                   seq_slot_busy[4*seq_ctx_slot_q[seq_rel_hdl][2]+seq_ctx_slot_q[seq_rel_hdl][1:0]])
  else $error("final pass released a slot it does not hold");
  a_zb_release :
  assert property (seq_rel && !seq_rd_pt_s1[PT_ERASE] |-> !seq_zb_free_q[seq_rd_zb_s1])
  else $error("final pass released a free z buffer");
  a_t_live :
  assert property (sol_t_valid |-> seq_ctx_valid_q[sol_t_pt[1:0]])
  else $error("solver sums for a free context");
  a_sb_release :
  assert property (dm_pass_done && dm_pass_final |-> chk_sb_held[dm_pass_hdl] &&
                   seq_sb_busy[4*chk_sb_of[dm_pass_hdl][3:2]+chk_sb_of[dm_pass_hdl][1:0]])
  else $error("final pass done for a context without an sbar buffer");
  a_ctx_release :
  assert property (dm_pass_done |-> seq_ctx_valid_q[dm_pass_hdl])
  else $error("pass done for a free context");

  // Final passes in block order, which is the handle ring order
  a_final_order :
  assert property (seq_sol_valid && seq_sol_first && seq_sol_pt[PT_FINAL] |->
                   seq_sol_pt[1:0] == chk_fin_exp)
  else $error("final pass of handle %0d issued out of block order", seq_sol_pt[1:0]);

  // No pass of a smaller N while an older block of a larger N has a pass to
  // issue before its final one
  a_switch_wait :
  assert property (seq_sol_valid && seq_sol_first |-> !chk_switch_wait)
  else $error("pass of handle %0d at N code %0d issued ahead of an older block's passes",
              sol_hdl, seq_sol_pt[PT_NCODE+:2]);

  // IG and B of a pass complete only once the demapper has left the pass before
  a_scalar_live :
  assert property (seq_gm_done |-> seq_ctx_valid_q[seq_gm_done_hdl] &&
                   seq_ctx_dm_q[seq_gm_done_hdl] == seq_ctx_pass_q[seq_gm_done_hdl])
  else $error("scalars of handle %0d replaced while the demapper still uses them",
              seq_gm_done_hdl);

  // Three blocks iterating, and two parts of one sbar bank in use in one cycle
  c_three_slots :
  cover property (chk_nslot == 3);
  c_sb_shared_cycle :
  cover property (dm_sb_rd_en && dm_sb_wr_en && dm_sb_rd_hdl != dm_sb_wr_hdl &&
                  seq_sb_rd_id[3:2] == seq_sb_wr_id[3:2]);

endmodule

bind bz_seq bz_seq_chk u_bz_seq_chk (.*);

