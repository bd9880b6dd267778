// Layout part: the solver's LDL column 1
module bz_sol_col1 (
    clk,
    rst_n,
    col_valid_in,
    col_p_in,
    col_x_in,
    col_l_in,
    col_v_in,
    col_t_in,
    col_lm_in,
    col_qexp_in,
    col_floor_in,
    col_piv_in,
    col_valid_out,
    col_p_out,
    col_x_out,
    col_l_out,
    col_v_out,
    col_t_out,
    col_lm_out,
    col_qexp_out,
    col_floor_out,
    col_piv_out
);
  `include "bz_defs.vh"
  `include "bz_solver.vh"

  input wire clk;
  input wire rst_n;
  input wire col_valid_in;
  input wire [BZ_SOL_P_W-1:0] col_p_in;
  input wire [BZ_SOL_X_W-1:0] col_x_in;
  input wire [BZ_SOL_L_W-1:0] col_l_in;
  input wire [BZ_Z_W-1:0] col_v_in;
  input wire [BZ_SOL_T_W-1:0] col_t_in;
  input wire [BZ_SOL_LM_W-1:0] col_lm_in;
  input wire [BZ_SOL_QX_W-1:0] col_qexp_in;
  input wire [BZ_SOL_DIAG_W-1:0] col_floor_in;
  input wire [BZ_NUSR-1:0] col_piv_in;
  output wire col_valid_out;
  output wire [BZ_SOL_P_W-1:0] col_p_out;
  output wire [BZ_SOL_X_W-1:0] col_x_out;
  output wire [BZ_SOL_L_W-1:0] col_l_out;
  output wire [BZ_Z_W-1:0] col_v_out;
  output wire [BZ_SOL_T_W-1:0] col_t_out;
  output wire [BZ_SOL_LM_W-1:0] col_lm_out;
  output wire [BZ_SOL_QX_W-1:0] col_qexp_out;
  output wire [BZ_SOL_DIAG_W-1:0] col_floor_out;
  output wire [BZ_NUSR-1:0] col_piv_out;

  bz_sol_col #(
      .COL(1)
  ) u_col (
      .clk          (clk),
      .rst_n        (rst_n),
      .col_valid_in (col_valid_in),
      .col_p_in     (col_p_in),
      .col_x_in     (col_x_in),
      .col_l_in     (col_l_in),
      .col_v_in     (col_v_in),
      .col_t_in     (col_t_in),
      .col_lm_in    (col_lm_in),
      .col_qexp_in  (col_qexp_in),
      .col_floor_in (col_floor_in),
      .col_piv_in   (col_piv_in),
      .col_valid_out(col_valid_out),
      .col_p_out    (col_p_out),
      .col_x_out    (col_x_out),
      .col_l_out    (col_l_out),
      .col_v_out    (col_v_out),
      .col_t_out    (col_t_out),
      .col_lm_out   (col_lm_out),
      .col_qexp_out (col_qexp_out),
      .col_floor_out(col_floor_out),
      .col_piv_out  (col_piv_out)
  );

endmodule
