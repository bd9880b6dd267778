// Soft demapper. Two IDFT samples a cycle (users 2c and 2c+1 at time n) pass a
// 20-stage pipeline with one enable: bias removal with the stored soft symbol,
// max-log LLRs, then on the final pass the LLR packer and FIFO, and on earlier
// passes the soft means back to the sbar buffer and the DFT plus the rho sums.
// The enable drops only when the LLR FIFO could not take every beat in flight.
// A first sample whose scalars are not ready is taken and waits in stage 1,
// with the input closed, while the later stages run on.
module bz_demap (
    clk,
    rst_n,
    xf_i_valid,
    xf_i_data,
    xf_i_n,
    xf_i_c,
    xf_i_pt,
    xf_i_first,
    xf_i_last,
    dm_i_ready,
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
    dm_d_valid,
    dm_d_data,
    dm_d_n,
    dm_d_c,
    dm_d_pt,
    dm_d_first,
    dm_d_last,
    dm_rho_valid,
    dm_rho_hdl,
    dm_rho,
    dm_pass_done,
    dm_pass_hdl,
    dm_pass_final,
    dm_ev_sat,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tdata,
    m_llr_tid,
    m_llr_tuser,
    m_llr_tlast
);
  `include "bz_defs.vh"
  `include "bz_demap.vh"

  localparam integer NLANE = 2;
  localparam integer NSC = BZ_NCTX * BZ_NUSR;
  localparam integer SBW_W = 4 * BZ_CPLX_W;
  localparam integer SB_KEEP_W = 3 * BZ_CPLX_W;
  localparam integer LLRS_W = DM_MB_MAX * BZ_LLR_W;
  localparam integer RSV_CAP_I = DM_FIFO_CAP - NLANE;
  localparam [DM_RSV_W-1:0] RSV_LIMIT = RSV_CAP_I[DM_RSV_W-1:0];

  // Control word that travels with each sample
  localparam integer CTL_PT_LSB = 0;
  localparam integer CTL_N_LSB = CTL_PT_LSB + BZ_PT_W;
  localparam integer CTL_C_LSB = CTL_N_LSB + BZ_LOG2NMAX;
  localparam integer CTL_FIRST_BIT = CTL_C_LSB + 2;
  localparam integer CTL_LAST_BIT = CTL_FIRST_BIT + 1;
  localparam integer CTL_ACT_LSB = CTL_LAST_BIT + 1;
  localparam integer CTL_MOD_LSB = CTL_ACT_LSB + NLANE;
  localparam integer CTL_W = CTL_MOD_LSB + 2 * NLANE;

  input wire clk;
  input wire rst_n;
  input wire xf_i_valid;
  input wire [NLANE*BZ_CPLX_W-1:0] xf_i_data;
  input wire [BZ_LOG2NMAX-1:0] xf_i_n;
  input wire [1:0] xf_i_c;
  input wire [BZ_PT_W-1:0] xf_i_pt;
  input wire xf_i_first;
  input wire xf_i_last;
  output wire dm_i_ready;
  input wire [BZ_NCTX-1:0] seq_ctx_rdy;
  input wire [NSC*BZ_F_W-1:0] seq_ctx_ig;
  input wire [NSC*BZ_F_W-1:0] seq_ctx_b;
  input wire [NSC*2-1:0] seq_ctx_mod;
  input wire [NSC-1:0] seq_ctx_mask;
  input wire [BZ_NCTX*BZ_TAG_W-1:0] seq_ctx_tag;
  input wire [BZ_NCTX*BZ_BLK_W-1:0] seq_ctx_blk;
  output wire dm_sb_rd_en;
  output wire [BZ_HDL_W-1:0] dm_sb_rd_hdl;
  output wire dm_sb_rd_bank;
  output wire [BZ_LOG2NMAX-1:0] dm_sb_rd_addr;
  input wire [SBW_W-1:0] seq_sb_rd_data;
  output wire dm_sb_wr_en;
  output wire [BZ_HDL_W-1:0] dm_sb_wr_hdl;
  output wire dm_sb_wr_bank;
  output wire [BZ_LOG2NMAX-1:0] dm_sb_wr_addr;
  output wire [SBW_W-1:0] dm_sb_wr_data;
  output wire dm_d_valid;
  output wire [NLANE*BZ_CPLX_W-1:0] dm_d_data;
  output wire [BZ_LOG2NMAX-1:0] dm_d_n;
  output wire [1:0] dm_d_c;
  output wire [BZ_PT_W-1:0] dm_d_pt;
  output wire dm_d_first;
  output wire dm_d_last;
  output wire dm_rho_valid;
  output wire [BZ_HDL_W-1:0] dm_rho_hdl;
  output wire [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  output reg dm_pass_done;
  output reg [BZ_HDL_W-1:0] dm_pass_hdl;
  output reg dm_pass_final;
  output reg [BZ_NUSR*BZ_SATCNT_W-1:0] dm_ev_sat;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output wire [BZ_LLR_DATA_W-1:0] m_llr_tdata;
  output wire [BZ_LLR_TID_W-1:0] m_llr_tid;
  output wire [BZ_LLR_TUSER_W-1:0] m_llr_tuser;
  output wire m_llr_tlast;

  integer k;
  genvar gl;
  genvar gd;

  // Stage valids and control
  reg [DM_NSTAGE:1] dm_vld_q;
  reg [CTL_W-1:0] dm_ctl_q[1:DM_NSTAGE];

  // Pipeline enable and input. The ready port is registered, so a first
  // sample is taken before its scalars are known to be ready. It then waits
  // in stage 1, which reloads the scalars of its handle until they are.
  reg [DM_RSV_W-1:0] dm_rsv_q;
  reg dm_pipe_en_q;
  reg dm_wait_q;
  wire dm_pipe_en = dm_pipe_en_q;
  wire dm_accept = xf_i_valid && dm_i_ready;
  wire [BZ_HDL_W-1:0] dm_hdl_s1 = dm_ctl_q[1][CTL_PT_LSB+BZ_PT_HDL_LSB+:BZ_HDL_W];
  wire [1:0] dm_c_s1 = dm_ctl_q[1][CTL_C_LSB+:2];
  wire dm_pass1_s1 = dm_ctl_q[1][CTL_PT_LSB+BZ_PT_PASS1_BIT];
  wire [BZ_HDL_W-1:0] dm_ctx_hdl = dm_wait_q ? dm_hdl_s1 : xf_i_pt[BZ_PT_HDL_LSB+:BZ_HDL_W];
  wire [1:0] dm_ctx_c = dm_wait_q ? dm_c_s1 : xf_i_c;
  wire dm_ctx_rdy = seq_ctx_rdy[dm_ctx_hdl];
  wire dm_wait_next = dm_wait_q ? !dm_ctx_rdy : (dm_accept && xf_i_first && !dm_ctx_rdy);
  wire dm_take = dm_wait_q ? dm_ctx_rdy : (dm_accept && !(xf_i_first && !dm_ctx_rdy));
  wire [NLANE-1:0] dm_act_in;
  wire [2*NLANE-1:0] dm_mod_in;
  wire [BZ_F_W-1:0] dm_ig_in[0:NLANE-1];

  assign dm_i_ready = dm_pipe_en && !dm_wait_q;

  generate
    for (gl = 0; gl < NLANE; gl = gl + 1) begin : g_ctx
      wire [4:0] index = {dm_ctx_hdl, dm_ctx_c, gl[0]};
      assign dm_ig_in[gl] = seq_ctx_ig[index*BZ_F_W+:BZ_F_W];
      assign dm_mod_in[2*gl+:2] = seq_ctx_mod[index*2+:2];
      assign dm_act_in[gl] = seq_ctx_mask[index];
    end
  endgenerate

  // Stage 1 loads a new sample, or reloads the scalars of a waiting one
  wire [CTL_ACT_LSB-1:0] dm_ctl_own = dm_wait_q ? dm_ctl_q[1][CTL_ACT_LSB-1:0] :
      {xf_i_last, xf_i_first, xf_i_c, xf_i_n, xf_i_pt};
  wire [CTL_W-1:0] dm_ctl_in = {dm_mod_in, dm_act_in, dm_ctl_own};

  // The last stage feeds the DFT, the sbar write-back and the rho sums, which
  // never wait, so its valid is a pulse per sample.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_vld_q  <= {DM_NSTAGE{1'b0}};
      dm_wait_q <= 1'b0;
    end else begin
      if (dm_pipe_en && !dm_wait_q) begin
        dm_vld_q[1] <= dm_accept;
      end
      if (dm_pipe_en) begin
        dm_vld_q[DM_NSTAGE-1:2] <= {dm_vld_q[DM_NSTAGE-2:2], dm_vld_q[1] && !dm_wait_q};
      end
      dm_vld_q[DM_NSTAGE] <= dm_pipe_en && dm_vld_q[DM_NSTAGE-1];
      dm_wait_q <= dm_wait_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 1; k <= DM_NSTAGE; k = k + 1) begin
        dm_ctl_q[k] <= {CTL_W{1'b0}};
      end
    end else begin
      if (dm_pipe_en || dm_wait_q) begin
        dm_ctl_q[1] <= dm_ctl_in;
      end
      if (dm_pipe_en) begin
        for (k = 2; k <= DM_NSTAGE; k = k + 1) begin
          dm_ctl_q[k] <= dm_ctl_q[k-1];
        end
      end
    end
  end

  // Control fields at the stages that use them
  wire [CTL_W-1:0] dm_ctl_s3 = dm_ctl_q[DM_S_SB];
  wire [CTL_W-1:0] dm_ctl_s11 = dm_ctl_q[DM_S_ERASE];
  wire [CTL_W-1:0] dm_ctl_s12 = dm_ctl_q[DM_S_LLR];
  wire [CTL_W-1:0] dm_ctl_s19 = dm_ctl_q[DM_S_ZERO];
  wire [CTL_W-1:0] dm_ctl_s20 = dm_ctl_q[DM_NSTAGE];

  wire [BZ_HDL_W-1:0] dm_hdl_s5 = dm_ctl_q[DM_S_B][CTL_PT_LSB+BZ_PT_HDL_LSB+:BZ_HDL_W];
  wire [1:0] dm_c_s5 = dm_ctl_q[DM_S_B][CTL_C_LSB+:2];
  wire [1:0] dm_ncode_s17 = dm_ctl_q[DM_S_NCODE][CTL_PT_LSB+BZ_PT_NCODE_LSB+:2];

  wire [BZ_HDL_W-1:0] dm_hdl_s12 = dm_ctl_s12[CTL_PT_LSB+BZ_PT_HDL_LSB+:BZ_HDL_W];
  wire [1:0] dm_ncode_s12 = dm_ctl_s12[CTL_PT_LSB+BZ_PT_NCODE_LSB+:2];
  wire dm_final_s12 = dm_ctl_s12[CTL_PT_LSB+BZ_PT_FINAL_BIT];
  wire dm_erase_s12 = dm_ctl_s12[CTL_PT_LSB+BZ_PT_ERASE_BIT];
  wire [BZ_LOG2NMAX-1:0] dm_n_s12 = dm_ctl_s12[CTL_N_LSB+:BZ_LOG2NMAX];
  wire [1:0] dm_c_s12 = dm_ctl_s12[CTL_C_LSB+:2];
  wire dm_last_s12 = dm_ctl_s12[CTL_LAST_BIT];
  wire [NLANE-1:0] dm_act_s12 = dm_ctl_s12[CTL_ACT_LSB+:NLANE];
  wire [2*NLANE-1:0] dm_mod_s12 = dm_ctl_s12[CTL_MOD_LSB+:2*NLANE];
  reg [BZ_LOG2NMAX-1:0] dm_nlast_s12;

  wire [BZ_HDL_W-1:0] dm_hdl_s20 = dm_ctl_s20[CTL_PT_LSB+BZ_PT_HDL_LSB+:BZ_HDL_W];
  wire [1:0] dm_ncode_s20 = dm_ctl_s20[CTL_PT_LSB+BZ_PT_NCODE_LSB+:2];
  wire dm_final_s20 = dm_ctl_s20[CTL_PT_LSB+BZ_PT_FINAL_BIT];
  wire [BZ_LOG2NMAX-1:0] dm_n_s20 = dm_ctl_s20[CTL_N_LSB+:BZ_LOG2NMAX];
  wire [1:0] dm_c_s20 = dm_ctl_s20[CTL_C_LSB+:2];

  wire dm_fire_s12 = dm_vld_q[DM_S_LLR] && dm_pipe_en;
  wire dm_out_s20 = dm_vld_q[DM_NSTAGE] && !dm_final_s20;

  always @(*) begin
    case (dm_ncode_s12)
      BZ_N64:  dm_nlast_s12 = 8'd63;
      BZ_N128: dm_nlast_s12 = 8'd127;
      default: dm_nlast_s12 = 8'd255;
    endcase
  end

  // sbar read: bank 0 in the cycle after a sample with c = 0 is taken with
  // its scalars, bank 1 in the cycle after that. Words land in one of two sets
  // by the parity of n, so time n+1 can arrive while time n is still being
  // used. Pass 1 reads nothing.
  reg dm_sb_rd0_q;
  reg dm_sb_rd1_q;
  reg [BZ_HDL_W-1:0] dm_sb_rd_hdl_q;
  reg [BZ_LOG2NMAX-1:0] dm_sb_rd_addr_q;
  reg dm_sb_cap1_q;
  reg dm_sb_set_q;
  reg [SBW_W-1:0] dm_sbw0_q[0:1];
  reg [SBW_W-1:0] dm_sbw1_q[0:1];
  wire dm_pass1_take = dm_wait_q ? dm_pass1_s1 : xf_i_pt[BZ_PT_PASS1_BIT];

  assign dm_sb_rd_en   = dm_sb_rd0_q || dm_sb_rd1_q;
  assign dm_sb_rd_bank = dm_sb_rd1_q;
  assign dm_sb_rd_hdl  = dm_sb_rd_hdl_q;
  assign dm_sb_rd_addr = dm_sb_rd_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_sb_rd0_q     <= 1'b0;
      dm_sb_rd1_q     <= 1'b0;
      dm_sb_cap1_q    <= 1'b0;
      dm_sb_rd_hdl_q  <= {BZ_HDL_W{1'b0}};
      dm_sb_rd_addr_q <= {BZ_LOG2NMAX{1'b0}};
      dm_sb_set_q     <= 1'b0;
    end else begin
      dm_sb_rd0_q  <= dm_take && (dm_ctx_c == 2'd0) && !dm_pass1_take;
      dm_sb_rd1_q  <= dm_sb_rd0_q;
      dm_sb_cap1_q <= dm_sb_rd1_q;
      if (dm_accept && (xf_i_c == 2'd0)) begin
        dm_sb_rd_hdl_q  <= xf_i_pt[BZ_PT_HDL_LSB+:BZ_HDL_W];
        dm_sb_rd_addr_q <= xf_i_n;
        dm_sb_set_q     <= xf_i_n[0];
      end
    end
  end

  // Bank 0 data returns in the cycle bank 1 is read
  always @(posedge clk) begin
    if (dm_sb_rd1_q) begin
      dm_sbw0_q[dm_sb_set_q] <= seq_sb_rd_data;
    end
    if (dm_sb_cap1_q) begin
      dm_sbw1_q[dm_sb_set_q] <= seq_sb_rd_data;
    end
  end

  // Soft symbol of each lane at stage 3, zero in pass 1 and for inactive users.
  // Bank 1 of a sample with c = 0 comes back while that sample is in stage 3,
  // so it is taken from the port there.
  wire dm_sb_set_s3 = dm_ctl_s3[CTL_N_LSB];
  wire [1:0] dm_c_s3 = dm_ctl_s3[CTL_C_LSB+:2];
  wire dm_pass1_s3 = dm_ctl_s3[CTL_PT_LSB+BZ_PT_PASS1_BIT];
  wire [NLANE-1:0] dm_act_s3 = dm_ctl_s3[CTL_ACT_LSB+:NLANE];
  wire [SBW_W-1:0] dm_sbw_s3[0:NLANE-1];
  wire [BZ_CPLX_W-1:0] dm_sb_s3[0:NLANE-1];

  assign dm_sbw_s3[0] = dm_sbw0_q[dm_sb_set_s3];
  assign dm_sbw_s3[1] = (dm_sb_cap1_q && (dm_c_s3 == 2'd0)) ? seq_sb_rd_data : dm_sbw1_q[dm_sb_set_s3];

  // Lane datapaths, one per real dimension
  wire [BZ_F_W-1:0] dm_b_s5[0:NLANE-1];
  wire [LLRS_W-1:0] dm_llr_s12[0:2*NLANE-1];
  wire [DM_NSAT_W-1:0] dm_nsat_s12[0:2*NLANE-1];
  wire [DM_XMH_W-1:0] dm_xmh_s19[0:2*NLANE-1];
  wire [BZ_MANT_W-1:0] dm_sbar_s20[0:2*NLANE-1];
  wire [BZ_MANT_W-1:0] dm_dft_s20[0:2*NLANE-1];

  generate
    for (gl = 0; gl < NLANE; gl = gl + 1) begin : g_lane
      wire [4:0] b_index = {dm_hdl_s5, dm_c_s5, gl[0]};
      assign dm_sb_s3[gl] = (dm_pass1_s3 || !dm_act_s3[gl]) ? {BZ_CPLX_W{1'b0}} :
          dm_sbw_s3[gl][dm_c_s3*BZ_CPLX_W+:BZ_CPLX_W];
      assign dm_b_s5[gl] = seq_ctx_b[b_index*BZ_F_W+:BZ_F_W];

      for (gd = 0; gd < 2; gd = gd + 1) begin : g_dim
        bz_demap_dim u_dim (
            .clk(clk),
            .rst_n(rst_n),
            .dim_en(dm_pipe_en),
            .dim_hold_s1(dm_wait_q),
            .dim_y_s0(xf_i_data[gl*BZ_CPLX_W+gd*BZ_MANT_W+:BZ_MANT_W]),
            .dim_ig_s0(dm_ig_in[gl]),
            .dim_mod_s0(dm_mod_in[2*gl+:2]),
            .dim_sb_s3(dm_sb_s3[gl][gd*BZ_MANT_W+:BZ_MANT_W]),
            .dim_b_s5(dm_b_s5[gl]),
            .dim_erase_s11(dm_ctl_s11[CTL_PT_LSB+BZ_PT_ERASE_BIT]),
            .dim_ncode_s17(dm_ncode_s17),
            .dim_zero_s19(!dm_ctl_s19[CTL_ACT_LSB+gl]),
            .dim_llr_s12(dm_llr_s12[2*gl+gd]),
            .dim_nsat_s12(dm_nsat_s12[2*gl+gd]),
            .dim_xmh_s19(dm_xmh_s19[2*gl+gd]),
            .dim_sbar_s20(dm_sbar_s20[2*gl+gd]),
            .dim_dft_s20(dm_dft_s20[2*gl+gd])
        );
      end
    end
  endgenerate

  // LLR packers
  wire [NLANE-1:0] dm_emit;
  wire [NLANE-1:0] dm_beat_valid;
  wire [DM_BEAT_W-1:0] dm_beat[0:NLANE-1];
  wire [BZ_LLR_TUSER_W-1:0] dm_tuser_s12 = {
    dm_erase_s12,
    seq_ctx_tag[dm_hdl_s12*BZ_TAG_W+:BZ_TAG_W],
    seq_ctx_blk[dm_hdl_s12*BZ_BLK_W+:BZ_BLK_W]
  };

  generate
    for (gl = 0; gl < NLANE; gl = gl + 1) begin : g_pack
      bz_demap_pack u_pack (
          .clk(clk),
          .rst_n(rst_n),
          .pk_fire(dm_fire_s12 && dm_final_s12 && dm_act_s12[gl]),
          .pk_c(dm_c_s12),
          .pk_mod(dm_mod_s12[2*gl+:2]),
          .pk_first(dm_n_s12 == {BZ_LOG2NMAX{1'b0}}),
          .pk_last(dm_n_s12 == dm_nlast_s12),
          .pk_llr_i(dm_llr_s12[2*gl]),
          .pk_llr_q(dm_llr_s12[2*gl+1]),
          .pk_tid({dm_c_s12, gl[0]}),
          .pk_tuser(dm_tuser_s12),
          .pk_emit(dm_emit[gl]),
          .pk_beat_valid(dm_beat_valid[gl]),
          .pk_beat(dm_beat[gl])
      );
    end
  endgenerate

  // LLR FIFO
  bz_demap_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .ff_in_valid(dm_beat_valid),
      .ff_in_beat0(dm_beat[0]),
      .ff_in_beat1(dm_beat[1]),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata(m_llr_tdata),
      .m_llr_tid(m_llr_tid),
      .m_llr_tuser(m_llr_tuser),
      .m_llr_tlast(m_llr_tlast)
  );

  // FIFO reservation: two beats per final-pass sample from the moment it is
  // taken, returned at the packer for lanes that give no beat and at the port
  // for every beat sent. The enable is registered from the next count to keep
  // the compare off its wide fanout.
  wire [NLANE-1:0] dm_nobeat = {NLANE{dm_fire_s12 && dm_final_s12}} & ~(dm_act_s12 & dm_emit);
  wire [1:0] dm_rsv_add = (dm_accept && xf_i_pt[BZ_PT_FINAL_BIT]) ? 2'd2 : 2'd0;
  wire [1:0] dm_rsv_sub = {1'b0, dm_nobeat[0]} + {1'b0, dm_nobeat[1]} + {1'b0, m_llr_tvalid && m_llr_tready};

  wire [DM_RSV_W-1:0] dm_rsv_next = dm_rsv_q + {{(DM_RSV_W - 2) {1'b0}}, dm_rsv_add} -
      {{(DM_RSV_W - 2) {1'b0}}, dm_rsv_sub};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_rsv_q     <= {DM_RSV_W{1'b0}};
      dm_pipe_en_q <= 1'b1;
    end else begin
      dm_rsv_q     <= dm_rsv_next;
      dm_pipe_en_q <= (dm_rsv_next <= RSV_LIMIT);
    end
  end

  // Saturation events, final passes only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_ev_sat <= {(BZ_NUSR * BZ_SATCNT_W) {1'b0}};
    end else begin
      for (k = 0; k < BZ_NUSR; k = k + 1) begin
        if (dm_fire_s12 && dm_final_s12 && (k[2:1] == dm_c_s12) && dm_act_s12[k%NLANE]) begin
          dm_ev_sat[k*BZ_SATCNT_W+:BZ_SATCNT_W] <= {1'b0, dm_nsat_s12[2*(k%NLANE)]} +
              {1'b0, dm_nsat_s12[2*(k%NLANE)+1]};
        end else begin
          dm_ev_sat[k*BZ_SATCNT_W+:BZ_SATCNT_W] <= {BZ_SATCNT_W{1'b0}};
        end
      end
    end
  end

  // DFT input
  assign dm_d_valid = dm_out_s20;
  assign dm_d_data = {dm_dft_s20[3], dm_dft_s20[2], dm_dft_s20[1], dm_dft_s20[0]};
  assign dm_d_n = dm_n_s20;
  assign dm_d_c = dm_c_s20;
  assign dm_d_pt = dm_ctl_s20[CTL_PT_LSB+:BZ_PT_W];
  assign dm_d_first = dm_ctl_s20[CTL_FIRST_BIT];
  assign dm_d_last = dm_ctl_s20[CTL_LAST_BIT];

  // sbar write-back. The four users of a bank word are gathered over c = 0..3
  // and both bank words are then written within two cycles, each in a cycle
  // where its bank is not being read.
  reg [SB_KEEP_W-1:0] dm_col0_q;
  reg [SB_KEEP_W-1:0] dm_col1_q;
  reg [SBW_W-1:0] dm_wb0_q;
  reg [SBW_W-1:0] dm_wb1_q;
  reg [1:0] dm_wb_pend_q;
  reg [BZ_HDL_W-1:0] dm_wb_hdl_q;
  reg [BZ_LOG2NMAX-1:0] dm_wb_addr_q;
  wire [BZ_CPLX_W-1:0] dm_sbar0_s20 = {dm_sbar_s20[1], dm_sbar_s20[0]};
  wire [BZ_CPLX_W-1:0] dm_sbar1_s20 = {dm_sbar_s20[3], dm_sbar_s20[2]};
  wire dm_wb_word = dm_out_s20 && (dm_c_s20 == 2'd3);
  wire dm_wb1_go = dm_wb_pend_q[1] && !dm_sb_rd1_q;
  wire dm_wb0_go = dm_wb_pend_q[0] && !dm_sb_rd0_q && !dm_wb1_go;

  assign dm_sb_wr_en   = dm_wb1_go || dm_wb0_go;
  assign dm_sb_wr_bank = dm_wb1_go;
  assign dm_sb_wr_hdl  = dm_wb_hdl_q;
  assign dm_sb_wr_addr = dm_wb_addr_q;
  assign dm_sb_wr_data = dm_wb1_go ? dm_wb1_q : dm_wb0_q;

  always @(posedge clk) begin
    if (dm_out_s20) begin
      case (dm_c_s20)
        2'd0: begin
          dm_col0_q[0+:BZ_CPLX_W] <= dm_sbar0_s20;
          dm_col1_q[0+:BZ_CPLX_W] <= dm_sbar1_s20;
        end
        2'd1: begin
          dm_col0_q[BZ_CPLX_W+:BZ_CPLX_W] <= dm_sbar0_s20;
          dm_col1_q[BZ_CPLX_W+:BZ_CPLX_W] <= dm_sbar1_s20;
        end
        2'd2: begin
          dm_col0_q[2*BZ_CPLX_W+:BZ_CPLX_W] <= dm_sbar0_s20;
          dm_col1_q[2*BZ_CPLX_W+:BZ_CPLX_W] <= dm_sbar1_s20;
        end
        default: begin
          dm_wb0_q <= {dm_sbar0_s20, dm_col0_q};
          dm_wb1_q <= {dm_sbar1_s20, dm_col1_q};
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_wb_pend_q <= 2'b00;
      dm_wb_hdl_q  <= {BZ_HDL_W{1'b0}};
      dm_wb_addr_q <= {BZ_LOG2NMAX{1'b0}};
    end else if (dm_wb_word) begin
      dm_wb_pend_q <= 2'b11;
      dm_wb_hdl_q  <= dm_hdl_s20;
      dm_wb_addr_q <= dm_n_s20;
    end else begin
      dm_wb_pend_q <= dm_wb_pend_q & ~{dm_wb1_go, dm_wb0_go};
    end
  end

  // Reliability
  reg [DM_TERM_W-1:0] dm_term_s20[0:NLANE-1];

  always @(posedge clk) begin
    if (dm_pipe_en) begin
      for (k = 0; k < NLANE; k = k + 1) begin
        if (dm_ctl_s19[CTL_ACT_LSB+k]) begin
          dm_term_s20[k] <= {dm_xmh_s19[2*k][DM_XMH_W-1], dm_xmh_s19[2*k]} +
              {dm_xmh_s19[2*k+1][DM_XMH_W-1], dm_xmh_s19[2*k+1]};
        end else begin
          dm_term_s20[k] <= {DM_TERM_W{1'b0}};
        end
      end
    end
  end

  bz_demap_rho u_rho (
      .clk(clk),
      .rst_n(rst_n),
      .rho_in_valid(dm_out_s20),
      .rho_in_c(dm_c_s20),
      .rho_in_first(dm_n_s20 == {BZ_LOG2NMAX{1'b0}}),
      .rho_in_last(dm_ctl_s20[CTL_LAST_BIT]),
      .rho_in_term0(dm_term_s20[0]),
      .rho_in_term1(dm_term_s20[1]),
      .rho_in_hdl(dm_hdl_s20),
      .rho_in_ncode(dm_ncode_s20),
      .rho_in_mod(seq_ctx_mod[dm_hdl_s20*2*BZ_NUSR+:2*BZ_NUSR]),
      .rho_in_mask(seq_ctx_mask[dm_hdl_s20*BZ_NUSR+:BZ_NUSR]),
      .dm_rho_valid(dm_rho_valid),
      .dm_rho_hdl(dm_rho_hdl),
      .dm_rho(dm_rho)
  );

  // Pass done: a final pass once its last beats are in the FIFO, any other
  // pass in the cycle after its rho
  reg dm_final_done_q;
  reg [BZ_HDL_W-1:0] dm_final_hdl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_final_done_q <= 1'b0;
      dm_final_hdl_q  <= {BZ_HDL_W{1'b0}};
      dm_pass_done    <= 1'b0;
      dm_pass_hdl     <= {BZ_HDL_W{1'b0}};
      dm_pass_final   <= 1'b0;
    end else begin
      dm_final_done_q <= dm_fire_s12 && dm_final_s12 && dm_last_s12;
      if (dm_fire_s12 && dm_final_s12 && dm_last_s12) begin
        dm_final_hdl_q <= dm_hdl_s12;
      end
      dm_pass_done  <= dm_final_done_q || dm_rho_valid;
      dm_pass_hdl   <= dm_final_done_q ? dm_final_hdl_q : dm_rho_hdl;
      dm_pass_final <= dm_final_done_q;
    end
  end

endmodule
