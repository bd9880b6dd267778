// Subcarrier solver. A loaded LDL^H per subcarrier gives the corrections e
// and the gamma terms t, and t is summed over the pass. Subcarriers come at
// most one every four cycles, and the multipliers and delay slots are shared
// over those four cycles. Stage 1 registers the inputs, the front end runs to
// stage 8, each LDL column takes 14 stages and the back substitution 22, and
// the outputs are registered once more: BZ_SOL_LAT cycles, with no stall.
// The solve runs on the equilibrated matrix, and the output register scales
// each correction back by its own 2^q. The input and output stages and the
// delay lines beside the parts sit in bz_sol_io, so that this level holds
// only the instances of parts with a layout of their own.
module bz_solver (
    clk,
    rst_n,
    seq_sol_valid,
    seq_sol_z,
    seq_sol_xb,
    seq_sol_lu,
    seq_sol_mask,
    seq_sol_pt,
    seq_sol_first,
    seq_sol_last,
    chan_g_rd_data,
    sol_e_valid,
    sol_e_data,
    sol_e_pt,
    sol_e_first,
    sol_e_last,
    sol_t_valid,
    sol_t_pt,
    sol_t_sum,
    sol_ev_pivot
);
  `include "bz_defs.vh"
  `include "bz_solver.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_sol_valid;
  input wire [BZ_Z_W-1:0] seq_sol_z;
  input wire [BZ_Z_W-1:0] seq_sol_xb;
  input wire [BZ_NUSR*BZ_LU_W-1:0] seq_sol_lu;
  input wire [BZ_NUSR-1:0] seq_sol_mask;
  input wire [BZ_PT_W-1:0] seq_sol_pt;
  input wire seq_sol_first;
  input wire seq_sol_last;
  input wire [BZ_G_W-1:0] chan_g_rd_data;
  output wire sol_e_valid;
  output wire [BZ_Z_W-1:0] sol_e_data;
  output wire [BZ_PT_W-1:0] sol_e_pt;
  output wire sol_e_first;
  output wire sol_e_last;
  output wire sol_t_valid;
  output wire [BZ_PT_W-1:0] sol_t_pt;
  output wire [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  output wire [BZ_NUSR-1:0] sol_ev_pivot;

  genvar j;

  // Input stage
  wire sol_valid_s1;
  wire [BZ_G_W-1:0] sol_g_s1;
  wire [BZ_Z_W-1:0] sol_z_s1;
  wire [BZ_Z_W-1:0] sol_xb_s1;
  wire [BZ_NUSR*BZ_LU_W-1:0] sol_lu_s1;
  wire [BZ_NUSR-1:0] sol_mask_s1;
  wire sol_erase_s1;
  wire sol_pass1_s1;

  // Front end
  wire [BZ_SOL_P_W-1:0] sol_p_bus[0:BZ_NUSR];
  wire [BZ_SOL_X_W-1:0] sol_x_bus[0:BZ_NUSR];
  wire [BZ_SOL_L_W-1:0] sol_l_bus[0:BZ_NUSR];
  wire [BZ_Z_W-1:0] sol_v_bus[0:BZ_NUSR];
  wire [BZ_SOL_T_W-1:0] sol_t_bus[0:BZ_NUSR];
  wire [BZ_SOL_LM_W-1:0] sol_lm_bus[0:BZ_NUSR];
  wire [BZ_SOL_QX_W-1:0] sol_qexp_bus[0:BZ_NUSR];
  wire [BZ_SOL_DIAG_W-1:0] sol_floor_bus[0:BZ_NUSR];
  wire [BZ_NUSR-1:0] sol_piv_bus[0:BZ_NUSR];
  wire [BZ_NUSR:0] sol_valid_bus;

  bz_sol_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .fr_valid_s1(sol_valid_s1),
      .fr_gd_s1(sol_g_s1[BZ_GDIAG_W-1:0]),
      .fr_go_s1(sol_g_s1[BZ_GDIAG_W+:BZ_GOFF_W]),
      .fr_s_s1(sol_g_s1[BZ_G_W-1-:BZ_GEXP_W]),
      .fr_zm_s1(sol_z_s1),
      .fr_xb_s1(sol_xb_s1),
      .fr_lu_s1(sol_lu_s1),
      .fr_mask_s1(sol_mask_s1),
      .fr_erase_s1(sol_erase_s1),
      .fr_pass1_s1(sol_pass1_s1),
      .fr_p_s8(sol_p_bus[0]),
      .fr_x_out(sol_x_bus[0]),
      .fr_lm_s8(sol_lm_bus[0]),
      .fr_qexp_s8(sol_qexp_bus[0]),
      .fr_floor_s8(sol_floor_bus[0])
  );

  assign sol_l_bus[0]   = {BZ_SOL_L_W{1'b0}};
  assign sol_v_bus[0]   = {BZ_Z_W{1'b0}};
  assign sol_t_bus[0]   = {BZ_SOL_T_W{1'b0}};
  assign sol_piv_bus[0] = {BZ_NUSR{1'b0}};

  // LDL columns
  generate
    for (j = 0; j < BZ_NUSR; j = j + 1) begin : g_col
      bz_sol_col #(
          .COL(j)
      ) u_col (
          .clk(clk),
          .rst_n(rst_n),
          .col_valid_in(sol_valid_bus[j]),
          .col_p_in(sol_p_bus[j]),
          .col_x_in(sol_x_bus[j]),
          .col_l_in(sol_l_bus[j]),
          .col_v_in(sol_v_bus[j]),
          .col_t_in(sol_t_bus[j]),
          .col_lm_in(sol_lm_bus[j]),
          .col_qexp_in(sol_qexp_bus[j]),
          .col_floor_in(sol_floor_bus[j]),
          .col_piv_in(sol_piv_bus[j]),
          .col_valid_out(sol_valid_bus[j+1]),
          .col_p_out(sol_p_bus[j+1]),
          .col_x_out(sol_x_bus[j+1]),
          .col_l_out(sol_l_bus[j+1]),
          .col_v_out(sol_v_bus[j+1]),
          .col_t_out(sol_t_bus[j+1]),
          .col_lm_out(sol_lm_bus[j+1]),
          .col_qexp_out(sol_qexp_bus[j+1]),
          .col_floor_out(sol_floor_bus[j+1]),
          .col_piv_out(sol_piv_bus[j+1])
      );
    end
  endgenerate

  // Back substitution
  wire [BZ_Z_W-1:0] sol_e_s;
  wire [BZ_NUSR*BZ_T_W-1:0] sol_t_s;

  bz_sol_back u_back (
      .clk(clk),
      .rst_n(rst_n),
      .bk_valid_s0(sol_valid_bus[BZ_NUSR]),
      .bk_l_s0(sol_l_bus[BZ_NUSR]),
      .bk_v_s0(sol_v_bus[BZ_NUSR]),
      .bk_t_s0(sol_t_bus[BZ_NUSR]),
      .bk_e_out(sol_e_s),
      .bk_t_out(sol_t_s)
  );

  // Input and output stages, and the delay lines around the parts
  bz_sol_io u_io (
      .clk(clk),
      .rst_n(rst_n),
      .seq_sol_valid(seq_sol_valid),
      .seq_sol_z(seq_sol_z),
      .seq_sol_xb(seq_sol_xb),
      .seq_sol_lu(seq_sol_lu),
      .seq_sol_mask(seq_sol_mask),
      .seq_sol_pt(seq_sol_pt),
      .seq_sol_first(seq_sol_first),
      .seq_sol_last(seq_sol_last),
      .chan_g_rd_data(chan_g_rd_data),
      .sol_valid_s1(sol_valid_s1),
      .sol_g_s1(sol_g_s1),
      .sol_z_s1(sol_z_s1),
      .sol_xb_s1(sol_xb_s1),
      .sol_lu_s1(sol_lu_s1),
      .sol_mask_s1(sol_mask_s1),
      .sol_erase_s1(sol_erase_s1),
      .sol_pass1_s1(sol_pass1_s1),
      .sol_front_valid(sol_valid_bus[0]),
      .sol_ldl_valid(sol_valid_bus[BZ_NUSR]),
      .sol_ldl_qexp(sol_qexp_bus[BZ_NUSR]),
      .sol_ldl_piv(sol_piv_bus[BZ_NUSR]),
      .sol_e_s(sol_e_s),
      .sol_t_s(sol_t_s),
      .sol_e_valid(sol_e_valid),
      .sol_e_data(sol_e_data),
      .sol_e_pt(sol_e_pt),
      .sol_e_first(sol_e_first),
      .sol_e_last(sol_e_last),
      .sol_t_valid(sol_t_valid),
      .sol_t_pt(sol_t_pt),
      .sol_t_sum(sol_t_sum),
      .sol_ev_pivot(sol_ev_pivot)
  );

endmodule
