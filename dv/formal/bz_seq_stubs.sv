// Free stand-ins for the sequencer's scalar unit and buffer RAMs. Their outputs
// are left undriven, which the prover reads as unconstrained inputs.

module bz_seq_scal (
    clk,
    rst_n,
    sc_alloc_valid,
    sc_alloc_hdl,
    sc_alloc_noise,
    sc_ctx_ncode,
    sc_ctx_mod,
    sc_ctx_noise,
    sol_t_valid,
    sol_t_pt,
    sol_t_sum,
    dm_rho_valid,
    dm_rho_hdl,
    dm_rho,
    sc_lu,
    sc_ig,
    sc_b,
    sc_gm,
    sc_rho,
    sc_lu_done,
    sc_lu_done_hdl,
    sc_gm_done,
    sc_gm_done_hdl
);
  `include "bz_defs.vh"
  `include "bz_seq_defs.vh"

  localparam integer NSC = BZ_NCTX * BZ_NUSR;

  input wire clk;
  input wire rst_n;
  input wire sc_alloc_valid;
  input wire [BZ_HDL_W-1:0] sc_alloc_hdl;
  input wire [BZ_RHO_W-1:0] sc_alloc_noise;
  input wire [BZ_NCTX*2-1:0] sc_ctx_ncode;
  input wire [BZ_NCTX*2*BZ_NUSR-1:0] sc_ctx_mod;
  input wire [BZ_NCTX*BZ_RHO_W-1:0] sc_ctx_noise;
  input wire sol_t_valid;
  input wire [BZ_PT_W-1:0] sol_t_pt;
  input wire [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  input wire dm_rho_valid;
  input wire [BZ_HDL_W-1:0] dm_rho_hdl;
  input wire [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  output wire [NSC*BZ_LU_W-1:0] sc_lu;
  output wire [NSC*BZ_F_W-1:0] sc_ig;
  output wire [NSC*BZ_F_W-1:0] sc_b;
  output wire [NSC*BZ_GAMMA_W-1:0] sc_gm;
  output wire [NSC*BZ_RHO_W-1:0] sc_rho;
  output wire sc_lu_done;
  output wire [BZ_HDL_W-1:0] sc_lu_done_hdl;
  output wire sc_gm_done;
  output wire [BZ_HDL_W-1:0] sc_gm_done_hdl;
endmodule

module bz_seq_bufs (
    clk,
    rst_n,
    mf_z_wr_en,
    mf_z_wr_buf,
    mf_z_wr_addr,
    mf_z_wr_data,
    bf_z_rd_en,
    bf_z_rd_buf,
    bf_z_rd_addr,
    bf_z_rd_data,
    xf_xb_wr_en,
    bf_xb_wr_buf,
    bf_xb_wr_addr,
    xf_xb_wr_data,
    bf_xb_rd_en,
    bf_xb_rd_buf,
    bf_xb_rd_addr,
    bf_xb_rd_data,
    dm_sb_rd_en,
    bf_sb_rd_buf,
    dm_sb_rd_bank,
    bf_sb_rd_addr,
    seq_sb_rd_data,
    dm_sb_wr_en,
    bf_sb_wr_buf,
    dm_sb_wr_bank,
    bf_sb_wr_addr,
    dm_sb_wr_data
);
  `include "bz_defs.vh"

  localparam integer ADDR_W = BZ_LOG2NMAX;
  localparam integer SB_W = BZ_Z_W / 2;
  localparam integer NSBANK = 2 * BZ_NSBUF;

  input wire clk;
  input wire rst_n;
  input wire mf_z_wr_en;
  input wire [1:0] mf_z_wr_buf;
  input wire [ADDR_W-1:0] mf_z_wr_addr;
  input wire [BZ_Z_W-1:0] mf_z_wr_data;
  input wire bf_z_rd_en;
  input wire [1:0] bf_z_rd_buf;
  input wire [ADDR_W-1:0] bf_z_rd_addr;
  output wire [BZ_Z_W-1:0] bf_z_rd_data;
  input wire xf_xb_wr_en;
  input wire bf_xb_wr_buf;
  input wire [ADDR_W-1:0] bf_xb_wr_addr;
  input wire [BZ_Z_W-1:0] xf_xb_wr_data;
  input wire bf_xb_rd_en;
  input wire bf_xb_rd_buf;
  input wire [ADDR_W-1:0] bf_xb_rd_addr;
  output wire [BZ_Z_W-1:0] bf_xb_rd_data;
  input wire dm_sb_rd_en;
  input wire [1:0] bf_sb_rd_buf;
  input wire dm_sb_rd_bank;
  input wire [ADDR_W-1:0] bf_sb_rd_addr;
  output wire [SB_W-1:0] seq_sb_rd_data;
  input wire dm_sb_wr_en;
  input wire [1:0] bf_sb_wr_buf;
  input wire dm_sb_wr_bank;
  input wire [ADDR_W-1:0] bf_sb_wr_addr;
  input wire [SB_W-1:0] dm_sb_wr_data;
endmodule
