// Sequencer: block contexts, pass issue and buffer ownership. Each complete block
// takes the next of four contexts. Whenever the solver is free we start the
// oldest pass that may run and feed it one subcarrier every four cycles in
// bit-reversed order, behind the DFT's write count and within the IDFT credit.
// Pass 1 takes an iteration slot and an sbar buffer, which are parts of split
// physical buffers at N < 256, so up to three blocks iterate at small N.
module bz_seq (
    clk,
    rst_n,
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
    mf_blk_zbuf,
    seq_g_rd_en,
    seq_g_rd_buf,
    seq_g_rd_addr,
    seq_gbuf_release,
    seq_gbuf_release_idx,
    seq_sol_valid,
    seq_sol_z,
    seq_sol_xb,
    seq_sol_lu,
    seq_sol_mask,
    seq_sol_pt,
    seq_sol_first,
    seq_sol_last,
    sol_t_valid,
    sol_t_pt,
    sol_t_sum,
    xf_idft_pop,
    xf_xb_wr_en,
    xf_xb_hdl,
    xf_xb_addr,
    xf_xb_wr_data,
    xf_xb_last,
    seq_ctx_rdy,
    seq_ctx_ig,
    seq_ctx_b,
    seq_ctx_mod,
    seq_ctx_mask,
    seq_ctx_tag,
    seq_ctx_blk,
    dm_sb_rd_en,
    dm_sb_rd_hdl,
    dm_sb_rd_bank,
    dm_sb_rd_addr,
    seq_sb_rd_data,
    dm_sb_wr_en,
    dm_sb_wr_hdl,
    dm_sb_wr_bank,
    dm_sb_wr_addr,
    dm_sb_wr_data,
    dm_rho_valid,
    dm_rho_hdl,
    dm_rho,
    dm_pass_done,
    dm_pass_hdl,
    dm_pass_final,
    seq_rt_done,
    seq_st_valid,
    seq_st_tag,
    seq_st_blk,
    seq_st_gamma,
    seq_st_rho
);
  `include "bz_defs.vh"
  `include "bz_seq_defs.vh"

  localparam integer ADDR_W = BZ_LOG2NMAX;
  localparam integer NSC = BZ_NCTX * BZ_NUSR;
  localparam integer SB_W = BZ_Z_W / 2;
  localparam integer MOD_W = 2 * BZ_NUSR;
  localparam integer PASS_W = 3;
  localparam integer WCNT_W = BZ_LOG2NMAX + 1;
  localparam [SEQ_CREDIT_W-1:0] CREDIT_MAX = BZ_IDFT_FIFO_DEPTH[SEQ_CREDIT_W-1:0];
  localparam [1:0] GAP_LOAD = SEQ_ISSUE_GAP[1:0] - 2'd1;

  input wire clk;
  input wire rst_n;
  output wire seq_zb_free;
  output reg [1:0] seq_zb_idx;
  input wire mf_zb_take;
  input wire mf_z_wr_en;
  input wire [1:0] mf_z_wr_buf;
  input wire [ADDR_W-1:0] mf_z_wr_addr;
  input wire [BZ_Z_W-1:0] mf_z_wr_data;
  output wire seq_blk_ready;
  input wire mf_blk_valid;
  input wire [BZ_BCTX_W-1:0] mf_blk_ctx;
  input wire [1:0] mf_blk_zbuf;
  output reg seq_g_rd_en;
  output reg [1:0] seq_g_rd_buf;
  output reg [ADDR_W-1:0] seq_g_rd_addr;
  output reg seq_gbuf_release;
  output reg [1:0] seq_gbuf_release_idx;
  output reg seq_sol_valid;
  output reg [BZ_Z_W-1:0] seq_sol_z;
  output reg [BZ_Z_W-1:0] seq_sol_xb;
  output reg [BZ_NUSR*BZ_LU_W-1:0] seq_sol_lu;
  output reg [BZ_NUSR-1:0] seq_sol_mask;
  output reg [BZ_PT_W-1:0] seq_sol_pt;
  output reg seq_sol_first;
  output reg seq_sol_last;
  input wire sol_t_valid;
  input wire [BZ_PT_W-1:0] sol_t_pt;
  input wire [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  input wire xf_idft_pop;
  input wire xf_xb_wr_en;
  input wire [BZ_HDL_W-1:0] xf_xb_hdl;
  input wire [ADDR_W-1:0] xf_xb_addr;
  input wire [BZ_Z_W-1:0] xf_xb_wr_data;
  // verilator lint_off UNUSEDSIGNAL
  // The write count, not the frame marker, tells a pass how far it may read
  input wire xf_xb_last;
  // verilator lint_on UNUSEDSIGNAL
  output wire [BZ_NCTX-1:0] seq_ctx_rdy;
  output wire [NSC*BZ_F_W-1:0] seq_ctx_ig;
  output wire [NSC*BZ_F_W-1:0] seq_ctx_b;
  output wire [BZ_NCTX*MOD_W-1:0] seq_ctx_mod;
  output wire [BZ_NCTX*BZ_NUSR-1:0] seq_ctx_mask;
  output wire [BZ_NCTX*BZ_TAG_W-1:0] seq_ctx_tag;
  output wire [BZ_NCTX*BZ_BLK_W-1:0] seq_ctx_blk;
  input wire dm_sb_rd_en;
  input wire [BZ_HDL_W-1:0] dm_sb_rd_hdl;
  input wire dm_sb_rd_bank;
  input wire [ADDR_W-1:0] dm_sb_rd_addr;
  output wire [SB_W-1:0] seq_sb_rd_data;
  input wire dm_sb_wr_en;
  input wire [BZ_HDL_W-1:0] dm_sb_wr_hdl;
  input wire dm_sb_wr_bank;
  input wire [ADDR_W-1:0] dm_sb_wr_addr;
  input wire [SB_W-1:0] dm_sb_wr_data;
  input wire dm_rho_valid;
  input wire [BZ_HDL_W-1:0] dm_rho_hdl;
  input wire [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  input wire dm_pass_done;
  input wire [BZ_HDL_W-1:0] dm_pass_hdl;
  input wire dm_pass_final;
  output reg seq_rt_done;
  output reg seq_st_valid;
  output reg [BZ_TAG_W-1:0] seq_st_tag;
  output reg [BZ_BLK_W-1:0] seq_st_blk;
  output reg [BZ_NUSR*BZ_GAMMA_W-1:0] seq_st_gamma;
  output reg [BZ_NUSR*BZ_RHO_W-1:0] seq_st_rho;

  integer h;
  integer i;
  integer u;

  // Block contexts
  reg [BZ_BCTX_W-1:0] seq_ctx_q[0:BZ_NCTX-1];
  reg [BZ_NCTX-1:0] seq_ctx_valid_q;
  reg [1:0] seq_ctx_zb_q[0:BZ_NCTX-1];
  reg [SEQ_XB_ID_W-1:0] seq_ctx_slot_q[0:BZ_NCTX-1];
  reg [SEQ_SB_ID_W-1:0] seq_ctx_sb_q[0:BZ_NCTX-1];
  reg [BZ_NCTX-1:0] seq_ctx_wait;
  reg [PASS_W-1:0] seq_ctx_pass_q[0:BZ_NCTX-1];
  reg [PASS_W-1:0] seq_ctx_dm_q[0:BZ_NCTX-1];
  reg [PASS_W-1:0] seq_ctx_sc_q[0:BZ_NCTX-1];
  reg [BZ_NCTX-1:0] seq_ctx_lu_ok_q;
  reg [BZ_HDL_W-1:0] seq_alloc_ptr_q;
  reg [BZ_HDL_W-1:0] seq_old_ptr_q;
  reg [BZ_HDL_W-1:0] seq_fin_ptr_q;
  reg [PASS_W-1:0] seq_ctx_npass[0:BZ_NCTX-1];

  // Buffer pools
  reg [BZ_NZBUF-1:0] seq_zb_free_q;
  reg [BZ_NZBUF-1:0] seq_zb_free_d;
  wire [3:0] seq_slot_avail;
  wire [4*SEQ_XB_ID_W-1:0] seq_slot_picks;
  wire [3:0] seq_sb_avail;
  wire [4*SEQ_SB_ID_W-1:0] seq_sb_picks;
  // verilator lint_off UNUSEDSIGNAL
  // Pool state, read by the checkers only
  wire [BZ_NXBUF*SEQ_NPART-1:0] seq_slot_busy;
  wire [BZ_NXBUF*2-1:0] seq_slot_ncode;
  wire [BZ_NSBUF*SEQ_NPART-1:0] seq_sb_busy;
  wire [BZ_NSBUF*2-1:0] seq_sb_ncode;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] seq_sel_ncode;
  wire [SEQ_XB_ID_W-1:0] seq_slot_pick;
  wire [SEQ_SB_ID_W-1:0] seq_sb_pick;
  wire seq_take;

  // DFT writes for each block since its last reading pass
  reg [WCNT_W-1:0] seq_wcnt_q[0:BZ_NCTX-1];

  // Physical buffer and address of each buffer port
  wire [SEQ_XB_ID_W-1:0] seq_xb_wr_id;
  wire [SEQ_XB_BUF_W-1:0] seq_xb_wr_buf;
  wire [ADDR_W-1:0] seq_xb_wr_addr;
  wire [ADDR_W-1:0] seq_xb_rd_addr;
  wire [SEQ_SB_ID_W-1:0] seq_sb_rd_id;
  wire [SEQ_SB_ID_W-1:0] seq_sb_wr_id;
  wire [ADDR_W-1:0] seq_sb_rd_addr;
  wire [ADDR_W-1:0] seq_sb_wr_addr;

  // Pass selection
  reg [BZ_NCTX-1:0] seq_cand;
  reg seq_sel_go;
  reg [BZ_HDL_W-1:0] seq_sel_hdl;
  reg [BZ_HDL_W-1:0] seq_age_hdl;
  wire seq_sel_pass1;
  wire seq_sel_final;
  wire [PASS_W-1:0] seq_sel_next;

  // Subcarrier issue
  reg seq_iss_active_q;
  reg [BZ_HDL_W-1:0] seq_iss_hdl_q;
  reg [ADDR_W-1:0] seq_iss_j_q;
  reg [ADDR_W-1:0] seq_iss_jlast_q;
  reg [1:0] seq_iss_ncode_q;
  reg seq_iss_pass1_q;
  reg seq_iss_final_q;
  reg seq_iss_erase_q;
  reg [1:0] seq_iss_zb_q;
  reg [SEQ_XB_ID_W-1:0] seq_iss_slot_q;
  reg [1:0] seq_iss_gbuf_q;
  reg [1:0] seq_gap_q;
  reg [SEQ_CREDIT_W-1:0] seq_credit_q;
  wire seq_iss_go;
  wire seq_iss_end;
  reg [ADDR_W-1:0] seq_iss_k;

  // Read pipeline: s1 reads z and xbar, s2 reads G, s3 is the solver input
  reg seq_rd_valid_s1;
  reg [ADDR_W-1:0] seq_rd_k_s1;
  reg [1:0] seq_rd_zb_s1;
  reg [SEQ_XB_ID_W-1:0] seq_rd_slot_s1;
  reg [1:0] seq_rd_gbuf_s1;
  reg [BZ_PT_W-1:0] seq_rd_pt_s1;
  reg seq_rd_first_s1;
  reg seq_rd_last_s1;
  reg seq_rd_valid_s2;
  reg [BZ_PT_W-1:0] seq_rd_pt_s2;
  reg seq_rd_first_s2;
  reg seq_rd_last_s2;
  wire [BZ_HDL_W-1:0] seq_rd_hdl_s2;
  wire [BZ_Z_W-1:0] seq_z_rd_data;
  wire [BZ_Z_W-1:0] seq_xb_rd_data;

  // Scalars
  wire [NSC*BZ_LU_W-1:0] seq_sc_lu;
  wire [NSC*BZ_GAMMA_W-1:0] seq_sc_gm;
  wire [NSC*BZ_RHO_W-1:0] seq_sc_rho;
  wire seq_lu_done;
  wire [BZ_HDL_W-1:0] seq_lu_done_hdl;
  wire seq_gm_done;
  wire [BZ_HDL_W-1:0] seq_gm_done_hdl;
  reg [BZ_NCTX*2-1:0] seq_ctx_ncode;
  reg [BZ_NCTX*BZ_RHO_W-1:0] seq_ctx_noise;

  // Events by handle
  wire [BZ_HDL_W-1:0] seq_t_hdl;
  wire seq_t_final;
  wire [BZ_HDL_W-1:0] seq_rel_hdl;
  wire seq_rel;
  wire seq_fin_done;
  reg [BZ_NUSR-1:0] seq_dm_mask;

  function [ADDR_W-1:0] bitrev;
    input [ADDR_W-1:0] j;
    input [1:0] ncode;
    reg [ADDR_W-1:0] r;
    integer b;
    begin
      for (b = 0; b < ADDR_W; b = b + 1) begin
        r[b] = j[ADDR_W-1-b];
      end
      case (ncode)
        BZ_N64:  bitrev = r >> 2;
        BZ_N128: bitrev = r >> 1;
        default: bitrev = r;
      endcase
    end
  endfunction

  // Address in a physical buffer: the part goes above the block's own bits
  function [ADDR_W-1:0] part_addr;
    input [ADDR_W-1:0] k;
    input [SEQ_PART_W-1:0] part;
    input [1:0] ncode;
    begin
      case (ncode)
        BZ_N64:  part_addr = {part, k[ADDR_W-3:0]};
        BZ_N128: part_addr = {part[0], k[ADDR_W-2:0]};
        default: part_addr = k;
      endcase
    end
  endfunction

  // Context fields
  always @(*) begin
    for (h = 0; h < BZ_NCTX; h = h + 1) begin
      seq_ctx_ncode[h*2+:2] = seq_ctx_q[h][BZ_C_DESC_LSB+BZ_D_NCODE_LSB+:2];
      seq_ctx_noise[h*BZ_RHO_W+:BZ_RHO_W] = seq_ctx_q[h][BZ_C_DESC_LSB+BZ_D_NOISE_LSB+:BZ_RHO_W];
      if (seq_ctx_q[h][BZ_C_ERASE_BIT] ||
          seq_ctx_q[h][BZ_C_DESC_LSB+BZ_D_PASS_LSB+:BZ_D_PASS_W] == {BZ_D_PASS_W{1'b0}}) begin
        seq_ctx_npass[h] = 3'd1;
      end else begin
        seq_ctx_npass[h] = seq_ctx_q[h][BZ_C_DESC_LSB+BZ_D_PASS_LSB+:BZ_D_PASS_W];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < BZ_NCTX; g = g + 1) begin : g_ctx
      assign seq_ctx_rdy[g] = seq_ctx_valid_q[g] && (seq_ctx_sc_q[g] == seq_ctx_dm_q[g]);
      assign seq_ctx_mod[g*MOD_W+:MOD_W] = seq_ctx_q[g][BZ_C_DESC_LSB+BZ_D_MOD_LSB+:MOD_W];
      assign seq_ctx_mask[g*BZ_NUSR+:BZ_NUSR] = seq_ctx_q[g][BZ_C_DESC_LSB+BZ_D_MASK_LSB+:BZ_NUSR];
      assign seq_ctx_tag[g*BZ_TAG_W+:BZ_TAG_W] = seq_ctx_q[g][BZ_C_DESC_LSB+BZ_D_TAG_LSB+:BZ_TAG_W];
      assign seq_ctx_blk[g*BZ_BLK_W+:BZ_BLK_W] = seq_ctx_q[g][BZ_C_BLK_LSB+:BZ_BLK_W];
    end
  endgenerate

  assign seq_blk_ready = !seq_ctx_valid_q[seq_alloc_ptr_q];

  // z buffer offer. The offered buffer stays the same until it is taken, so a
  // claimant may register the offer and act on it a cycle later. A release
  // changes the offer only while no buffer was offered.
  reg [1:0] seq_zb_pick;

  assign seq_zb_free = seq_zb_free_q[seq_zb_idx];

  always @(*) begin
    seq_zb_pick = 2'd0;
    for (i = BZ_NZBUF - 1; i >= 0; i = i - 1) begin
      if (seq_zb_free_d[i]) begin
        seq_zb_pick = i[1:0];
      end
    end
  end

  // After a switch to a smaller N, the blocks of the new N wait until every
  // older block of a larger N has issued the pass before its final one.
  // Alternating N on every pass would pay a change of N in the transforms each
  // time. Letting the new blocks fill the solver's wait for those final passes
  // costs two changes and no more.
  always @(*) begin
    for (h = 0; h < BZ_NCTX; h = h + 1) begin
      seq_ctx_wait[h] = 1'b0;
      for (i = 0; i < BZ_NCTX; i = i + 1) begin
        if (seq_ctx_valid_q[i] && seq_ctx_pass_q[i] + 3'd1 < seq_ctx_npass[i] &&
            seq_ctx_ncode[i*2+:2] > seq_ctx_ncode[h*2+:2] &&
            (i[BZ_HDL_W-1:0] - seq_old_ptr_q) < (h[BZ_HDL_W-1:0] - seq_old_ptr_q)) begin
          seq_ctx_wait[h] = 1'b1;
        end
      end
    end
  end

  // Oldest pass that may run
  always @(*) begin
    seq_cand = {BZ_NCTX{1'b0}};
    for (h = 0; h < BZ_NCTX; h = h + 1) begin
      if (seq_ctx_valid_q[h] && seq_ctx_lu_ok_q[h] && seq_ctx_pass_q[h] < seq_ctx_npass[h]) begin
        if (seq_ctx_pass_q[h] == {PASS_W{1'b0}}) begin
          seq_cand[h] = seq_slot_avail[seq_ctx_ncode[h*2+:2]] && seq_sb_avail[seq_ctx_ncode[h*2+:2]];
        end else begin
          seq_cand[h] = (seq_wcnt_q[h] != {WCNT_W{1'b0}});
        end
        if (seq_ctx_pass_q[h] + 3'd1 == seq_ctx_npass[h] && seq_fin_ptr_q != h[BZ_HDL_W-1:0]) begin
          seq_cand[h] = 1'b0;
        end
        if (seq_ctx_wait[h]) begin
          seq_cand[h] = 1'b0;
        end
      end
    end
    seq_sel_go  = 1'b0;
    seq_sel_hdl = seq_old_ptr_q;
    for (i = BZ_NCTX - 1; i >= 0; i = i - 1) begin
      seq_age_hdl = seq_old_ptr_q + i[BZ_HDL_W-1:0];
      if (seq_cand[seq_age_hdl]) begin
        seq_sel_go  = !seq_iss_active_q;
        seq_sel_hdl = seq_age_hdl;
      end
    end
  end

  assign seq_sel_next  = seq_ctx_pass_q[seq_sel_hdl] + 3'd1;
  assign seq_sel_pass1 = (seq_ctx_pass_q[seq_sel_hdl] == {PASS_W{1'b0}});
  assign seq_sel_final = (seq_sel_next == seq_ctx_npass[seq_sel_hdl]);

  assign seq_sel_ncode = seq_ctx_ncode[seq_sel_hdl*2+:2];
  assign seq_slot_pick = seq_slot_picks[seq_sel_ncode*SEQ_XB_ID_W+:SEQ_XB_ID_W];
  assign seq_sb_pick = seq_sb_picks[seq_sel_ncode*SEQ_SB_ID_W+:SEQ_SB_ID_W];
  assign seq_take = seq_sel_go && seq_sel_pass1;

  // One subcarrier every four cycles, behind the DFT and within the IDFT credit
  assign seq_iss_go = seq_iss_active_q && (seq_gap_q == 2'd0) && (seq_credit_q != CREDIT_MAX) &&
      (seq_iss_pass1_q || ({1'b0, seq_iss_j_q} < seq_wcnt_q[seq_iss_hdl_q]));
  assign seq_iss_end = seq_iss_go && (seq_iss_j_q == seq_iss_jlast_q);

  always @(*) begin
    seq_iss_k = bitrev(seq_iss_j_q, seq_iss_ncode_q);
  end

  // Releases
  assign seq_t_hdl = sol_t_pt[BZ_PT_HDL_LSB+:BZ_HDL_W];
  assign seq_t_final = sol_t_valid && sol_t_pt[BZ_PT_FINAL_BIT];
  assign seq_fin_done = dm_pass_done && dm_pass_final;

  // The final pass's last z and xbar reads free the z buffer and the slot. Holding
  // them to sol_t would cost the solver latency in every block period at full load.
  assign seq_rel_hdl = seq_rd_pt_s1[BZ_PT_HDL_LSB+:BZ_HDL_W];
  assign seq_rel = seq_rd_valid_s1 && seq_rd_last_s1 && seq_rd_pt_s1[BZ_PT_FINAL_BIT];

  always @(*) begin
    seq_zb_free_d = seq_zb_free_q;
    if (mf_zb_take) begin
      seq_zb_free_d[seq_zb_idx] = 1'b0;
    end
    if (seq_rel && !seq_rd_pt_s1[BZ_PT_ERASE_BIT]) begin
      seq_zb_free_d[seq_ctx_zb_q[seq_rel_hdl]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_zb_free_q <= {BZ_NZBUF{1'b1}};
      seq_zb_idx <= 2'd0;
    end else begin
      seq_zb_free_q <= seq_zb_free_d;
      if (!seq_zb_free_d[seq_zb_idx]) begin
        seq_zb_idx <= seq_zb_pick;
      end
    end
  end

  bz_seq_pool #(
      .NBUF (BZ_NXBUF),
      .BUF_W(SEQ_XB_BUF_W)
  ) u_slot_pool (
      .clk            (clk),
      .rst_n          (rst_n),
      .pool_take      (seq_take),
      .pool_take_ncode(seq_sel_ncode),
      .pool_free      (seq_rel),
      .pool_free_id   (seq_ctx_slot_q[seq_rel_hdl]),
      .pool_avail     (seq_slot_avail),
      .pool_pick      (seq_slot_picks),
      .pool_busy      (seq_slot_busy),
      .pool_ncode     (seq_slot_ncode)
  );

  bz_seq_pool #(
      .NBUF (BZ_NSBUF),
      .BUF_W(SEQ_SB_BUF_W)
  ) u_sb_pool (
      .clk            (clk),
      .rst_n          (rst_n),
      .pool_take      (seq_take),
      .pool_take_ncode(seq_sel_ncode),
      .pool_free      (seq_fin_done),
      .pool_free_id   (seq_ctx_sb_q[dm_pass_hdl]),
      .pool_avail     (seq_sb_avail),
      .pool_pick      (seq_sb_picks),
      .pool_busy      (seq_sb_busy),
      .pool_ncode     (seq_sb_ncode)
  );

  // Buffer ports in physical terms
  assign seq_xb_wr_id = seq_ctx_slot_q[xf_xb_hdl];
  assign seq_xb_wr_buf = seq_xb_wr_id[SEQ_XB_ID_W-1:SEQ_PART_W];
  assign seq_xb_wr_addr = part_addr(
      xf_xb_addr, seq_xb_wr_id[SEQ_PART_W-1:0], seq_ctx_ncode[xf_xb_hdl*2+:2]
  );
  assign seq_xb_rd_addr = part_addr(
      seq_rd_k_s1, seq_rd_slot_s1[SEQ_PART_W-1:0], seq_rd_pt_s1[BZ_PT_NCODE_LSB+:2]
  );
  assign seq_sb_rd_id = seq_ctx_sb_q[dm_sb_rd_hdl];
  assign seq_sb_wr_id = seq_ctx_sb_q[dm_sb_wr_hdl];
  assign seq_sb_rd_addr = part_addr(
      dm_sb_rd_addr, seq_sb_rd_id[SEQ_PART_W-1:0], seq_ctx_ncode[dm_sb_rd_hdl*2+:2]
  );
  assign seq_sb_wr_addr = part_addr(
      dm_sb_wr_addr, seq_sb_wr_id[SEQ_PART_W-1:0], seq_ctx_ncode[dm_sb_wr_hdl*2+:2]
  );

  // Context state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ctx_valid_q <= {BZ_NCTX{1'b0}};
      seq_ctx_lu_ok_q <= {BZ_NCTX{1'b0}};
      for (h = 0; h < BZ_NCTX; h = h + 1) begin
        seq_ctx_zb_q[h]   <= 2'd0;
        seq_ctx_slot_q[h] <= {SEQ_XB_ID_W{1'b0}};
        seq_ctx_sb_q[h]   <= {SEQ_SB_ID_W{1'b0}};
        seq_ctx_pass_q[h] <= {PASS_W{1'b0}};
        seq_ctx_dm_q[h]   <= {PASS_W{1'b0}};
        seq_ctx_sc_q[h]   <= {PASS_W{1'b0}};
      end
      seq_alloc_ptr_q <= {BZ_HDL_W{1'b0}};
      seq_old_ptr_q   <= {BZ_HDL_W{1'b0}};
      seq_fin_ptr_q   <= {BZ_HDL_W{1'b0}};
    end else begin
      if (mf_blk_valid) begin
        seq_ctx_valid_q[seq_alloc_ptr_q] <= 1'b1;
        seq_ctx_lu_ok_q[seq_alloc_ptr_q] <= 1'b1;
        seq_ctx_zb_q[seq_alloc_ptr_q]    <= mf_blk_zbuf;
        seq_ctx_pass_q[seq_alloc_ptr_q]  <= {PASS_W{1'b0}};
        seq_ctx_dm_q[seq_alloc_ptr_q]    <= 3'd1;
        seq_ctx_sc_q[seq_alloc_ptr_q]    <= {PASS_W{1'b0}};
        seq_alloc_ptr_q                  <= seq_alloc_ptr_q + 1'b1;
      end
      if (seq_sel_go) begin
        seq_ctx_pass_q[seq_sel_hdl]  <= seq_sel_next;
        seq_ctx_lu_ok_q[seq_sel_hdl] <= 1'b0;
        if (seq_sel_pass1) begin
          seq_ctx_slot_q[seq_sel_hdl] <= seq_slot_pick;
          seq_ctx_sb_q[seq_sel_hdl]   <= seq_sb_pick;
        end
        if (seq_sel_final) begin
          seq_fin_ptr_q <= seq_fin_ptr_q + 1'b1;
        end
      end
      if (seq_lu_done) begin
        seq_ctx_lu_ok_q[seq_lu_done_hdl] <= 1'b1;
      end
      if (seq_gm_done) begin
        seq_ctx_sc_q[seq_gm_done_hdl] <= seq_ctx_pass_q[seq_gm_done_hdl];
      end
      if (dm_pass_done && !dm_pass_final) begin
        seq_ctx_dm_q[dm_pass_hdl] <= seq_ctx_dm_q[dm_pass_hdl] + 3'd1;
      end
      if (seq_fin_done) begin
        seq_ctx_valid_q[dm_pass_hdl] <= 1'b0;
        seq_old_ptr_q <= seq_old_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (h = 0; h < BZ_NCTX; h = h + 1) begin
        seq_ctx_q[h] <= {BZ_BCTX_W{1'b0}};
      end
    end else if (mf_blk_valid) begin
      seq_ctx_q[seq_alloc_ptr_q] <= mf_blk_ctx;
    end
  end

  // Subcarrier issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_iss_active_q <= 1'b0;
      seq_iss_hdl_q    <= {BZ_HDL_W{1'b0}};
      seq_iss_j_q      <= {ADDR_W{1'b0}};
      seq_iss_jlast_q  <= {ADDR_W{1'b0}};
      seq_iss_ncode_q  <= 2'd0;
      seq_iss_pass1_q  <= 1'b0;
      seq_iss_final_q  <= 1'b0;
      seq_iss_erase_q  <= 1'b0;
      seq_iss_zb_q     <= 2'd0;
      seq_iss_slot_q   <= {SEQ_XB_ID_W{1'b0}};
      seq_iss_gbuf_q   <= 2'd0;
      seq_gap_q        <= 2'd0;
      seq_credit_q     <= {SEQ_CREDIT_W{1'b0}};
      for (i = 0; i < BZ_NCTX; i = i + 1) begin
        seq_wcnt_q[i] <= {WCNT_W{1'b0}};
      end
    end else begin
      if (seq_sel_go) begin
        seq_iss_active_q <= 1'b1;
        seq_iss_hdl_q    <= seq_sel_hdl;
        seq_iss_j_q      <= {ADDR_W{1'b0}};
        seq_iss_jlast_q  <= {ADDR_W{1'b1}} >> (2'd2 - seq_ctx_ncode[seq_sel_hdl*2+:2]);
        seq_iss_ncode_q  <= seq_ctx_ncode[seq_sel_hdl*2+:2];
        seq_iss_pass1_q  <= seq_sel_pass1;
        seq_iss_final_q  <= seq_sel_final;
        seq_iss_erase_q  <= seq_ctx_q[seq_sel_hdl][BZ_C_ERASE_BIT];
        seq_iss_zb_q     <= seq_ctx_zb_q[seq_sel_hdl];
        seq_iss_slot_q   <= seq_sel_pass1 ? seq_slot_pick : seq_ctx_slot_q[seq_sel_hdl];
        seq_iss_gbuf_q   <= seq_ctx_q[seq_sel_hdl][BZ_C_GBUF_LSB+:2];
      end else if (seq_iss_go) begin
        seq_iss_j_q <= seq_iss_j_q + 1'b1;
        if (seq_iss_end) begin
          seq_iss_active_q <= 1'b0;
        end
      end

      if (seq_iss_go) begin
        seq_gap_q <= GAP_LOAD;
      end else if (seq_gap_q != 2'd0) begin
        seq_gap_q <= seq_gap_q - 2'd1;
      end

      if (seq_iss_go && !xf_idft_pop) begin
        seq_credit_q <= seq_credit_q + 1'b1;
      end else if (!seq_iss_go && xf_idft_pop) begin
        seq_credit_q <= seq_credit_q - 1'b1;
      end

      // A block's count restarts when its reading pass has issued its last subcarrier
      for (i = 0; i < BZ_NCTX; i = i + 1) begin
        if (seq_iss_end && seq_iss_hdl_q == i[BZ_HDL_W-1:0]) begin
          seq_wcnt_q[i] <= (xf_xb_wr_en && xf_xb_hdl == i[BZ_HDL_W-1:0]) ? 9'd1 : 9'd0;
        end else if (xf_xb_wr_en && xf_xb_hdl == i[BZ_HDL_W-1:0]) begin
          seq_wcnt_q[i] <= seq_wcnt_q[i] + 1'b1;
        end
      end
    end
  end

  // Read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rd_valid_s1 <= 1'b0;
      seq_rd_valid_s2 <= 1'b0;
      seq_g_rd_en     <= 1'b0;
      seq_sol_valid   <= 1'b0;
    end else begin
      seq_rd_valid_s1 <= seq_iss_go;
      seq_rd_valid_s2 <= seq_rd_valid_s1;
      seq_g_rd_en     <= seq_rd_valid_s1;
      seq_sol_valid   <= seq_rd_valid_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rd_k_s1     <= {ADDR_W{1'b0}};
      seq_rd_zb_s1    <= 2'd0;
      seq_rd_slot_s1  <= {SEQ_XB_ID_W{1'b0}};
      seq_rd_gbuf_s1  <= 2'd0;
      seq_rd_pt_s1    <= {BZ_PT_W{1'b0}};
      seq_rd_first_s1 <= 1'b0;
      seq_rd_last_s1  <= 1'b0;
      seq_g_rd_buf    <= 2'd0;
      seq_g_rd_addr   <= {ADDR_W{1'b0}};
      seq_rd_pt_s2    <= {BZ_PT_W{1'b0}};
      seq_rd_first_s2 <= 1'b0;
      seq_rd_last_s2  <= 1'b0;
      seq_sol_mask    <= {BZ_NUSR{1'b0}};
      seq_sol_pt      <= {BZ_PT_W{1'b0}};
      seq_sol_first   <= 1'b0;
      seq_sol_last    <= 1'b0;
    end else begin
      if (seq_iss_go) begin
        seq_rd_k_s1 <= seq_iss_k;
        seq_rd_zb_s1 <= seq_iss_zb_q;
        seq_rd_slot_s1 <= seq_iss_slot_q;
        seq_rd_gbuf_s1 <= seq_iss_gbuf_q;
        seq_rd_pt_s1 <= {
          seq_iss_erase_q, seq_iss_pass1_q, seq_iss_final_q, seq_iss_ncode_q, seq_iss_hdl_q
        };
        seq_rd_first_s1 <= (seq_iss_j_q == {ADDR_W{1'b0}});
        seq_rd_last_s1 <= seq_iss_end;
      end
      if (seq_rd_valid_s1) begin
        seq_g_rd_buf    <= seq_rd_gbuf_s1;
        seq_g_rd_addr   <= seq_rd_k_s1;
        seq_rd_pt_s2    <= seq_rd_pt_s1;
        seq_rd_first_s2 <= seq_rd_first_s1;
        seq_rd_last_s2  <= seq_rd_last_s1;
      end
      if (seq_rd_valid_s2) begin
        seq_sol_mask  <= seq_ctx_mask[seq_rd_hdl_s2*BZ_NUSR+:BZ_NUSR];
        seq_sol_pt    <= seq_rd_pt_s2;
        seq_sol_first <= seq_rd_first_s2;
        seq_sol_last  <= seq_rd_last_s2;
      end
    end
  end

  // Solver operands
  always @(posedge clk) begin
    if (seq_rd_valid_s2) begin
      seq_sol_z  <= seq_rd_pt_s2[BZ_PT_ERASE_BIT] ? {BZ_Z_W{1'b0}} : seq_z_rd_data;
      seq_sol_xb <= seq_rd_pt_s2[BZ_PT_PASS1_BIT] ? {BZ_Z_W{1'b0}} : seq_xb_rd_data;
      seq_sol_lu <= seq_sc_lu[seq_rd_hdl_s2*BZ_NUSR*BZ_LU_W+:BZ_NUSR*BZ_LU_W];
    end
  end

  assign seq_rd_hdl_s2 = seq_rd_pt_s2[BZ_PT_HDL_LSB+:BZ_HDL_W];

  // Releases and status
  always @(*) begin
    seq_dm_mask = seq_ctx_q[dm_pass_hdl][BZ_C_DESC_LSB+BZ_D_MASK_LSB+:BZ_NUSR];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_gbuf_release     <= 1'b0;
      seq_gbuf_release_idx <= 2'd0;
      seq_rt_done          <= 1'b0;
      seq_st_valid         <= 1'b0;
    end else begin
      seq_gbuf_release <= seq_t_final && seq_ctx_q[seq_t_hdl][BZ_C_LAST_BIT];
      if (seq_t_final) begin
        seq_gbuf_release_idx <= seq_ctx_q[seq_t_hdl][BZ_C_GBUF_LSB+:2];
      end
      seq_rt_done  <= seq_fin_done && seq_ctx_q[dm_pass_hdl][BZ_C_LAST_BIT];
      seq_st_valid <= seq_fin_done && !seq_ctx_q[dm_pass_hdl][BZ_C_ERASE_BIT];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_st_tag <= {BZ_TAG_W{1'b0}};
      seq_st_blk <= {BZ_BLK_W{1'b0}};
    end else if (seq_fin_done) begin
      seq_st_tag <= seq_ctx_q[dm_pass_hdl][BZ_C_DESC_LSB+BZ_D_TAG_LSB+:BZ_TAG_W];
      seq_st_blk <= seq_ctx_q[dm_pass_hdl][BZ_C_BLK_LSB+:BZ_BLK_W];
    end
  end

  always @(posedge clk) begin
    if (seq_fin_done) begin
      for (u = 0; u < BZ_NUSR; u = u + 1) begin
        seq_st_gamma[u*BZ_GAMMA_W+:BZ_GAMMA_W] <= seq_dm_mask[u] ?
            seq_sc_gm[(dm_pass_hdl*BZ_NUSR+u)*BZ_GAMMA_W+:BZ_GAMMA_W] : {BZ_GAMMA_W{1'b0}};
        seq_st_rho[u*BZ_RHO_W+:BZ_RHO_W] <= seq_dm_mask[u] ?
            seq_sc_rho[(dm_pass_hdl*BZ_NUSR+u)*BZ_RHO_W+:BZ_RHO_W] : {BZ_RHO_W{1'b0}};
      end
    end
  end

  bz_seq_scal u_scal (
      .clk           (clk),
      .rst_n         (rst_n),
      .sc_alloc_valid(mf_blk_valid),
      .sc_alloc_hdl  (seq_alloc_ptr_q),
      .sc_alloc_noise(mf_blk_ctx[BZ_C_DESC_LSB+BZ_D_NOISE_LSB+:BZ_RHO_W]),
      .sc_ctx_ncode  (seq_ctx_ncode),
      .sc_ctx_mod    (seq_ctx_mod),
      .sc_ctx_noise  (seq_ctx_noise),
      .sol_t_valid   (sol_t_valid),
      .sol_t_pt      (sol_t_pt),
      .sol_t_sum     (sol_t_sum),
      .dm_rho_valid  (dm_rho_valid),
      .dm_rho_hdl    (dm_rho_hdl),
      .dm_rho        (dm_rho),
      .sc_lu         (seq_sc_lu),
      .sc_ig         (seq_ctx_ig),
      .sc_b          (seq_ctx_b),
      .sc_gm         (seq_sc_gm),
      .sc_rho        (seq_sc_rho),
      .sc_lu_done    (seq_lu_done),
      .sc_lu_done_hdl(seq_lu_done_hdl),
      .sc_gm_done    (seq_gm_done),
      .sc_gm_done_hdl(seq_gm_done_hdl)
  );

  bz_seq_bufs u_bufs (
      .clk           (clk),
      .rst_n         (rst_n),
      .mf_z_wr_en    (mf_z_wr_en),
      .mf_z_wr_buf   (mf_z_wr_buf),
      .mf_z_wr_addr  (mf_z_wr_addr),
      .mf_z_wr_data  (mf_z_wr_data),
      .bf_z_rd_en    (seq_rd_valid_s1 && !seq_rd_pt_s1[BZ_PT_ERASE_BIT]),
      .bf_z_rd_buf   (seq_rd_zb_s1),
      .bf_z_rd_addr  (seq_rd_k_s1),
      .bf_z_rd_data  (seq_z_rd_data),
      .xf_xb_wr_en   (xf_xb_wr_en),
      .bf_xb_wr_buf  (seq_xb_wr_buf),
      .bf_xb_wr_addr (seq_xb_wr_addr),
      .xf_xb_wr_data (xf_xb_wr_data),
      .bf_xb_rd_en   (seq_rd_valid_s1 && !seq_rd_pt_s1[BZ_PT_PASS1_BIT]),
      .bf_xb_rd_buf  (seq_rd_slot_s1[SEQ_XB_ID_W-1:SEQ_PART_W]),
      .bf_xb_rd_addr (seq_xb_rd_addr),
      .bf_xb_rd_data (seq_xb_rd_data),
      .dm_sb_rd_en   (dm_sb_rd_en),
      .bf_sb_rd_buf  (seq_sb_rd_id[SEQ_SB_ID_W-1:SEQ_PART_W]),
      .dm_sb_rd_bank (dm_sb_rd_bank),
      .bf_sb_rd_addr (seq_sb_rd_addr),
      .seq_sb_rd_data(seq_sb_rd_data),
      .dm_sb_wr_en   (dm_sb_wr_en),
      .bf_sb_wr_buf  (seq_sb_wr_id[SEQ_SB_ID_W-1:SEQ_PART_W]),
      .dm_sb_wr_bank (dm_sb_wr_bank),
      .bf_sb_wr_addr (seq_sb_wr_addr),
      .dm_sb_wr_data (dm_sb_wr_data)
  );

endmodule
