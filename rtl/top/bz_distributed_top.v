// Distributed build: four radio-unit streams in, LLRs out, APB control
module bz_distributed_top (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    s_ru_tvalid,
    s_ru_tready,
    s_ru_tdata,
    s_ru_tlast,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tdata,
    m_llr_tid,
    m_llr_tuser,
    m_llr_tlast
);
  `include "bz_defs.vh"

  localparam integer APB_ADDR_W = 12;
  localparam integer APB_DATA_W = 32;
  localparam integer APB_STRB_W = 4;
  localparam integer APB_PROT_W = 3;
  localparam integer SAMPLE2_W = 2 * BZ_CPLX_W;
  localparam integer SB_W = BZ_Z_W / 2;
  localparam integer NSC = BZ_NCTX * BZ_NUSR;
  localparam integer NORM_ACC_W = BZ_GACC_W + 1;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [APB_PROT_W-1:0] pprot;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  input wire [BZ_NRU-1:0] s_ru_tvalid;
  output wire [BZ_NRU-1:0] s_ru_tready;
  input wire [BZ_NRU*BZ_RU_W-1:0] s_ru_tdata;
  input wire [BZ_NRU-1:0] s_ru_tlast;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output wire [BZ_LLR_DATA_W-1:0] m_llr_tdata;
  output wire [BZ_LLR_TID_W-1:0] m_llr_tid;
  output wire [BZ_LLR_TUSER_W-1:0] m_llr_tuser;
  output wire m_llr_tlast;

  wire rst_sync_n;

  // Descriptor queue
  wire ctrl_ld_valid;
  wire [BZ_DESC_W-1:0] ctrl_ld_desc;
  wire comb_ld_done;
  wire comb_ld_erased;
  wire comb_ld_plane;
  wire [1:0] comb_ld_gbuf;
  wire ctrl_in_valid;
  wire [BZ_DESC_W-1:0] ctrl_in_desc;
  wire ctrl_in_erased;
  wire ctrl_in_plane;
  wire [1:0] ctrl_in_gbuf;
  wire comb_in_done;
  wire seq_rt_done;
  wire [BZ_TAG_W-1:0] ctrl_tail_tag;
  wire [BZ_QDEPTH*BZ_BLK_W-1:0] ctrl_queue_nblk;

  // Status and events
  wire seq_st_valid;
  wire [BZ_TAG_W-1:0] seq_st_tag;
  wire [BZ_BLK_W-1:0] seq_st_blk;
  wire [BZ_NUSR*BZ_GAMMA_W-1:0] seq_st_gamma;
  wire [BZ_NUSR*BZ_RHO_W-1:0] seq_st_rho;
  wire [BZ_NRU-1:0] comb_ev_late;
  wire [BZ_NRU-1:0] comb_ev_frame;
  wire [BZ_NUSR-1:0] sol_ev_pivot;
  wire [BZ_NUSR*BZ_SATCNT_W-1:0] dm_ev_sat;
  wire [BZ_CNT_W-1:0] ctrl_late_timeout;

  // Normalize path and G buffers
  wire comb_norm_valid;
  wire [BZ_NUSR*NORM_ACC_W-1:0] comb_norm_gd;
  wire [2*BZ_NOFF*NORM_ACC_W-1:0] comb_norm_go;
  wire [BZ_NUSR-1:0] comb_norm_mask;
  wire [BZ_LOG2NMAX-1:0] comb_norm_k;
  wire [1:0] comb_norm_gbuf;
  wire chan_norm_wr_valid;
  wire comb_gexp_rd_en;
  wire [1:0] comb_gexp_rd_buf;
  wire [BZ_LOG2NMAX-1:0] comb_gexp_rd_addr;
  wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;
  wire seq_g_rd_en;
  wire [1:0] seq_g_rd_buf;
  wire [BZ_LOG2NMAX-1:0] seq_g_rd_addr;
  wire [BZ_G_W-1:0] chan_g_rd_data;
  wire seq_gbuf_release;
  wire [1:0] seq_gbuf_release_idx;

  // z buffers and block contexts
  wire seq_zb_free;
  wire [1:0] seq_zb_idx;
  wire comb_zb_take;
  wire comb_z_wr_en;
  wire [1:0] comb_z_wr_buf;
  wire [BZ_LOG2NMAX-1:0] comb_z_wr_addr;
  wire [BZ_Z_W-1:0] comb_z_wr_data;
  wire seq_blk_ready;
  wire comb_blk_valid;
  wire [BZ_BCTX_W-1:0] comb_blk_ctx;
  wire [1:0] comb_blk_zbuf;

  // Solver input and output
  wire seq_sol_valid;
  wire [BZ_Z_W-1:0] seq_sol_z;
  wire [BZ_Z_W-1:0] seq_sol_xb;
  wire [BZ_NUSR*BZ_LU_W-1:0] seq_sol_lu;
  wire [BZ_NUSR-1:0] seq_sol_mask;
  wire [BZ_PT_W-1:0] seq_sol_pt;
  wire seq_sol_first;
  wire seq_sol_last;
  wire sol_e_valid;
  wire [BZ_Z_W-1:0] sol_e_data;
  wire [BZ_PT_W-1:0] sol_e_pt;
  wire sol_e_first;
  wire sol_e_last;
  wire sol_t_valid;
  wire [BZ_PT_W-1:0] sol_t_pt;
  wire [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;

  // Transforms
  wire xf_idft_pop;
  wire xf_i_valid;
  wire dm_i_ready;
  wire [SAMPLE2_W-1:0] xf_i_data;
  wire [BZ_LOG2NMAX-1:0] xf_i_n;
  wire [1:0] xf_i_c;
  wire [BZ_PT_W-1:0] xf_i_pt;
  wire xf_i_first;
  wire xf_i_last;
  wire dm_d_valid;
  wire [SAMPLE2_W-1:0] dm_d_data;
  wire [BZ_LOG2NMAX-1:0] dm_d_n;
  wire [1:0] dm_d_c;
  wire [BZ_PT_W-1:0] dm_d_pt;
  wire dm_d_first;
  wire dm_d_last;
  wire xf_xb_wr_en;
  wire [BZ_HDL_W-1:0] xf_xb_hdl;
  wire [BZ_LOG2NMAX-1:0] xf_xb_addr;
  wire [BZ_Z_W-1:0] xf_xb_wr_data;
  wire xf_xb_last;

  // Demapper and sequencer
  wire [BZ_NCTX-1:0] seq_ctx_rdy;
  wire [NSC*BZ_F_W-1:0] seq_ctx_ig;
  wire [NSC*BZ_F_W-1:0] seq_ctx_b;
  wire [BZ_NCTX*2*BZ_NUSR-1:0] seq_ctx_mod;
  wire [BZ_NCTX*BZ_NUSR-1:0] seq_ctx_mask;
  wire [BZ_NCTX*BZ_TAG_W-1:0] seq_ctx_tag;
  wire [BZ_NCTX*BZ_BLK_W-1:0] seq_ctx_blk;
  wire dm_sb_rd_en;
  wire [BZ_HDL_W-1:0] dm_sb_rd_hdl;
  wire dm_sb_rd_bank;
  wire [BZ_LOG2NMAX-1:0] dm_sb_rd_addr;
  wire [SB_W-1:0] seq_sb_rd_data;
  wire dm_sb_wr_en;
  wire [BZ_HDL_W-1:0] dm_sb_wr_hdl;
  wire dm_sb_wr_bank;
  wire [BZ_LOG2NMAX-1:0] dm_sb_wr_addr;
  wire [SB_W-1:0] dm_sb_wr_data;
  wire dm_rho_valid;
  wire [BZ_HDL_W-1:0] dm_rho_hdl;
  wire [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  wire dm_pass_done;
  wire [BZ_HDL_W-1:0] dm_pass_hdl;
  wire dm_pass_final;

  bz_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  bz_ctrl #(
      .BUILD(1)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .ctrl_ld_valid    (ctrl_ld_valid),
      .ctrl_ld_desc     (ctrl_ld_desc),
      .chan_ld_done     (comb_ld_done),
      .chan_ld_erased   (comb_ld_erased),
      .chan_ld_plane    (comb_ld_plane),
      .chan_ld_gbuf     (comb_ld_gbuf),
      .ctrl_in_valid    (ctrl_in_valid),
      .ctrl_in_desc     (ctrl_in_desc),
      .ctrl_in_erased   (ctrl_in_erased),
      .ctrl_in_plane    (ctrl_in_plane),
      .ctrl_in_gbuf     (ctrl_in_gbuf),
      .mf_in_done       (comb_in_done),
      .seq_rt_done      (seq_rt_done),
      .seq_st_valid     (seq_st_valid),
      .seq_st_tag       (seq_st_tag),
      .seq_st_blk       (seq_st_blk),
      .seq_st_gamma     (seq_st_gamma),
      .seq_st_rho       (seq_st_rho),
      .chan_ev_chan_err (1'b0),
      .mf_ev_ant_err    (1'b0),
      .sol_ev_pivot     (sol_ev_pivot),
      .dm_ev_sat        (dm_ev_sat),
      .comb_ev_late     (comb_ev_late),
      .comb_ev_frame    (comb_ev_frame),
      .ctrl_late_timeout(ctrl_late_timeout),
      .ctrl_tail_tag    (ctrl_tail_tag),
      .ctrl_queue_nblk  (ctrl_queue_nblk)
  );

  bz_comb u_comb (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_ru_tvalid         (s_ru_tvalid),
      .s_ru_tready         (s_ru_tready),
      .s_ru_tdata          (s_ru_tdata),
      .s_ru_tlast          (s_ru_tlast),
      .ctrl_ld_valid       (ctrl_ld_valid),
      .ctrl_ld_desc        (ctrl_ld_desc),
      .comb_ld_done        (comb_ld_done),
      .comb_ld_erased      (comb_ld_erased),
      .comb_ld_plane       (comb_ld_plane),
      .comb_ld_gbuf        (comb_ld_gbuf),
      .ctrl_in_valid       (ctrl_in_valid),
      .ctrl_in_desc        (ctrl_in_desc),
      .ctrl_in_erased      (ctrl_in_erased),
      .ctrl_in_plane       (ctrl_in_plane),
      .ctrl_in_gbuf        (ctrl_in_gbuf),
      .comb_in_done        (comb_in_done),
      .ctrl_tail_tag       (ctrl_tail_tag),
      .ctrl_queue_nblk     (ctrl_queue_nblk),
      .ctrl_late_timeout   (ctrl_late_timeout),
      .comb_ev_late        (comb_ev_late),
      .comb_ev_frame       (comb_ev_frame),
      .comb_norm_valid     (comb_norm_valid),
      .comb_norm_gd        (comb_norm_gd),
      .comb_norm_go        (comb_norm_go),
      .comb_norm_mask      (comb_norm_mask),
      .comb_norm_k         (comb_norm_k),
      .comb_norm_gbuf      (comb_norm_gbuf),
      .chan_norm_wr_valid  (chan_norm_wr_valid),
      .comb_gexp_rd_en     (comb_gexp_rd_en),
      .comb_gexp_rd_buf    (comb_gexp_rd_buf),
      .comb_gexp_rd_addr   (comb_gexp_rd_addr),
      .chan_gexp_rd_data   (chan_gexp_rd_data),
      .seq_gbuf_release    (seq_gbuf_release),
      .seq_gbuf_release_idx(seq_gbuf_release_idx),
      .seq_zb_free         (seq_zb_free),
      .seq_zb_idx          (seq_zb_idx),
      .comb_zb_take        (comb_zb_take),
      .comb_z_wr_en        (comb_z_wr_en),
      .comb_z_wr_buf       (comb_z_wr_buf),
      .comb_z_wr_addr      (comb_z_wr_addr),
      .comb_z_wr_data      (comb_z_wr_data),
      .seq_blk_ready       (seq_blk_ready),
      .comb_blk_valid      (comb_blk_valid),
      .comb_blk_ctx        (comb_blk_ctx),
      .comb_blk_zbuf       (comb_blk_zbuf)
  );

  // The central build's normalize path and G buffers, fed by the combiner
  bz_chan_norm #(
      .NORM_ACC_W(NORM_ACC_W)
  ) u_norm (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .norm_in_valid    (comb_norm_valid),
      .norm_in_gd       (comb_norm_gd),
      .norm_in_go       (comb_norm_go),
      .norm_in_mask     (comb_norm_mask),
      .norm_in_k        (comb_norm_k),
      .norm_in_gbuf     (comb_norm_gbuf),
      .norm_wr_valid    (chan_norm_wr_valid),
      .seq_g_rd_en      (seq_g_rd_en),
      .seq_g_rd_buf     (seq_g_rd_buf),
      .seq_g_rd_addr    (seq_g_rd_addr),
      .chan_g_rd_data   (chan_g_rd_data),
      .mf_gexp_rd_en    (comb_gexp_rd_en),
      .mf_gexp_rd_buf   (comb_gexp_rd_buf),
      .mf_gexp_rd_addr  (comb_gexp_rd_addr),
      .chan_gexp_rd_data(chan_gexp_rd_data)
  );

  bz_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .seq_zb_free         (seq_zb_free),
      .seq_zb_idx          (seq_zb_idx),
      .mf_zb_take          (comb_zb_take),
      .mf_z_wr_en          (comb_z_wr_en),
      .mf_z_wr_buf         (comb_z_wr_buf),
      .mf_z_wr_addr        (comb_z_wr_addr),
      .mf_z_wr_data        (comb_z_wr_data),
      .seq_blk_ready       (seq_blk_ready),
      .mf_blk_valid        (comb_blk_valid),
      .mf_blk_ctx          (comb_blk_ctx),
      .mf_blk_zbuf         (comb_blk_zbuf),
      .seq_g_rd_en         (seq_g_rd_en),
      .seq_g_rd_buf        (seq_g_rd_buf),
      .seq_g_rd_addr       (seq_g_rd_addr),
      .seq_gbuf_release    (seq_gbuf_release),
      .seq_gbuf_release_idx(seq_gbuf_release_idx),
      .seq_sol_valid       (seq_sol_valid),
      .seq_sol_z           (seq_sol_z),
      .seq_sol_xb          (seq_sol_xb),
      .seq_sol_lu          (seq_sol_lu),
      .seq_sol_mask        (seq_sol_mask),
      .seq_sol_pt          (seq_sol_pt),
      .seq_sol_first       (seq_sol_first),
      .seq_sol_last        (seq_sol_last),
      .sol_t_valid         (sol_t_valid),
      .sol_t_pt            (sol_t_pt),
      .sol_t_sum           (sol_t_sum),
      .xf_idft_pop         (xf_idft_pop),
      .xf_xb_wr_en         (xf_xb_wr_en),
      .xf_xb_hdl           (xf_xb_hdl),
      .xf_xb_addr          (xf_xb_addr),
      .xf_xb_wr_data       (xf_xb_wr_data),
      .xf_xb_last          (xf_xb_last),
      .seq_ctx_rdy         (seq_ctx_rdy),
      .seq_ctx_ig          (seq_ctx_ig),
      .seq_ctx_b           (seq_ctx_b),
      .seq_ctx_mod         (seq_ctx_mod),
      .seq_ctx_mask        (seq_ctx_mask),
      .seq_ctx_tag         (seq_ctx_tag),
      .seq_ctx_blk         (seq_ctx_blk),
      .dm_sb_rd_en         (dm_sb_rd_en),
      .dm_sb_rd_hdl        (dm_sb_rd_hdl),
      .dm_sb_rd_bank       (dm_sb_rd_bank),
      .dm_sb_rd_addr       (dm_sb_rd_addr),
      .seq_sb_rd_data      (seq_sb_rd_data),
      .dm_sb_wr_en         (dm_sb_wr_en),
      .dm_sb_wr_hdl        (dm_sb_wr_hdl),
      .dm_sb_wr_bank       (dm_sb_wr_bank),
      .dm_sb_wr_addr       (dm_sb_wr_addr),
      .dm_sb_wr_data       (dm_sb_wr_data),
      .dm_rho_valid        (dm_rho_valid),
      .dm_rho_hdl          (dm_rho_hdl),
      .dm_rho              (dm_rho),
      .dm_pass_done        (dm_pass_done),
      .dm_pass_hdl         (dm_pass_hdl),
      .dm_pass_final       (dm_pass_final),
      .seq_rt_done         (seq_rt_done),
      .seq_st_valid        (seq_st_valid),
      .seq_st_tag          (seq_st_tag),
      .seq_st_blk          (seq_st_blk),
      .seq_st_gamma        (seq_st_gamma),
      .seq_st_rho          (seq_st_rho)
  );

  bz_solver u_solver (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .seq_sol_valid (seq_sol_valid),
      .seq_sol_z     (seq_sol_z),
      .seq_sol_xb    (seq_sol_xb),
      .seq_sol_lu    (seq_sol_lu),
      .seq_sol_mask  (seq_sol_mask),
      .seq_sol_pt    (seq_sol_pt),
      .seq_sol_first (seq_sol_first),
      .seq_sol_last  (seq_sol_last),
      .chan_g_rd_data(chan_g_rd_data),
      .sol_e_valid   (sol_e_valid),
      .sol_e_data    (sol_e_data),
      .sol_e_pt      (sol_e_pt),
      .sol_e_first   (sol_e_first),
      .sol_e_last    (sol_e_last),
      .sol_t_valid   (sol_t_valid),
      .sol_t_pt      (sol_t_pt),
      .sol_t_sum     (sol_t_sum),
      .sol_ev_pivot  (sol_ev_pivot)
  );

  bz_xform u_xform (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .sol_e_valid  (sol_e_valid),
      .sol_e_data   (sol_e_data),
      .sol_e_pt     (sol_e_pt),
      .sol_e_first  (sol_e_first),
      .sol_e_last   (sol_e_last),
      .xf_idft_pop  (xf_idft_pop),
      .xf_i_valid   (xf_i_valid),
      .dm_i_ready   (dm_i_ready),
      .xf_i_data    (xf_i_data),
      .xf_i_n       (xf_i_n),
      .xf_i_c       (xf_i_c),
      .xf_i_pt      (xf_i_pt),
      .xf_i_first   (xf_i_first),
      .xf_i_last    (xf_i_last),
      .dm_d_valid   (dm_d_valid),
      .dm_d_data    (dm_d_data),
      .dm_d_n       (dm_d_n),
      .dm_d_c       (dm_d_c),
      .dm_d_pt      (dm_d_pt),
      .dm_d_first   (dm_d_first),
      .dm_d_last    (dm_d_last),
      .xf_xb_wr_en  (xf_xb_wr_en),
      .xf_xb_hdl    (xf_xb_hdl),
      .xf_xb_addr   (xf_xb_addr),
      .xf_xb_wr_data(xf_xb_wr_data),
      .xf_xb_last   (xf_xb_last)
  );

  bz_demap u_demap (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .xf_i_valid    (xf_i_valid),
      .dm_i_ready    (dm_i_ready),
      .xf_i_data     (xf_i_data),
      .xf_i_n        (xf_i_n),
      .xf_i_c        (xf_i_c),
      .xf_i_pt       (xf_i_pt),
      .xf_i_first    (xf_i_first),
      .xf_i_last     (xf_i_last),
      .seq_ctx_rdy   (seq_ctx_rdy),
      .seq_ctx_ig    (seq_ctx_ig),
      .seq_ctx_b     (seq_ctx_b),
      .seq_ctx_mod   (seq_ctx_mod),
      .seq_ctx_mask  (seq_ctx_mask),
      .seq_ctx_tag   (seq_ctx_tag),
      .seq_ctx_blk   (seq_ctx_blk),
      .dm_sb_rd_en   (dm_sb_rd_en),
      .dm_sb_rd_hdl  (dm_sb_rd_hdl),
      .dm_sb_rd_bank (dm_sb_rd_bank),
      .dm_sb_rd_addr (dm_sb_rd_addr),
      .seq_sb_rd_data(seq_sb_rd_data),
      .dm_sb_wr_en   (dm_sb_wr_en),
      .dm_sb_wr_hdl  (dm_sb_wr_hdl),
      .dm_sb_wr_bank (dm_sb_wr_bank),
      .dm_sb_wr_addr (dm_sb_wr_addr),
      .dm_sb_wr_data (dm_sb_wr_data),
      .dm_rho_valid  (dm_rho_valid),
      .dm_rho_hdl    (dm_rho_hdl),
      .dm_rho        (dm_rho),
      .dm_pass_done  (dm_pass_done),
      .dm_pass_hdl   (dm_pass_hdl),
      .dm_pass_final (dm_pass_final),
      .dm_d_valid    (dm_d_valid),
      .dm_d_data     (dm_d_data),
      .dm_d_n        (dm_d_n),
      .dm_d_c        (dm_d_c),
      .dm_d_pt       (dm_d_pt),
      .dm_d_first    (dm_d_first),
      .dm_d_last     (dm_d_last),
      .dm_ev_sat     (dm_ev_sat),
      .m_llr_tvalid  (m_llr_tvalid),
      .m_llr_tready  (m_llr_tready),
      .m_llr_tdata   (m_llr_tdata),
      .m_llr_tid     (m_llr_tid),
      .m_llr_tuser   (m_llr_tuser),
      .m_llr_tlast   (m_llr_tlast)
  );

endmodule
