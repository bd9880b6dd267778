// Solver input and output stages. Stage 1 registers the subcarrier for the
// front end, and delay lines carry the valid, the side band (mask, pass tag,
// first, last), and the exponents q and pivot flags of the last column past
// the parts that do not carry them. The output register scales each
// correction back by its own 2^q and sums t over the pass.
module bz_sol_io (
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
    sol_valid_s1,
    sol_g_s1,
    sol_z_s1,
    sol_xb_s1,
    sol_lu_s1,
    sol_mask_s1,
    sol_erase_s1,
    sol_pass1_s1,
    sol_front_valid,
    sol_ldl_valid,
    sol_ldl_qexp,
    sol_ldl_piv,
    sol_e_s,
    sol_t_s,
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
  `include "bz_sol_func.vh"

  localparam integer CTRL_W = BZ_NUSR + BZ_PT_W + 2;
  localparam integer CTRL_DLY = BZ_SOL_LAT - 2;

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
  output reg sol_valid_s1;
  output reg [BZ_G_W-1:0] sol_g_s1;
  output reg [BZ_Z_W-1:0] sol_z_s1;
  output reg [BZ_Z_W-1:0] sol_xb_s1;
  output reg [BZ_NUSR*BZ_LU_W-1:0] sol_lu_s1;
  output reg [BZ_NUSR-1:0] sol_mask_s1;
  output wire sol_erase_s1;
  output wire sol_pass1_s1;
  output wire sol_front_valid;
  input wire sol_ldl_valid;
  input wire [BZ_SOL_QX_W-1:0] sol_ldl_qexp;
  input wire [BZ_NUSR-1:0] sol_ldl_piv;
  input wire [BZ_Z_W-1:0] sol_e_s;
  input wire [BZ_NUSR*BZ_T_W-1:0] sol_t_s;
  output reg sol_e_valid;
  output reg [BZ_Z_W-1:0] sol_e_data;
  output reg [BZ_PT_W-1:0] sol_e_pt;
  output reg sol_e_first;
  output reg sol_e_last;
  output reg sol_t_valid;
  output wire [BZ_PT_W-1:0] sol_t_pt;
  output wire [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  output reg [BZ_NUSR-1:0] sol_ev_pivot;

  genvar u;

  // Input stage
  reg [BZ_PT_W-1:0] sol_pt_s1;
  reg sol_first_s1;
  reg sol_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_valid_s1 <= 1'b0;
      sol_mask_s1 <= {BZ_NUSR{1'b0}};
      sol_pt_s1 <= {BZ_PT_W{1'b0}};
      sol_first_s1 <= 1'b0;
      sol_last_s1 <= 1'b0;
    end else begin
      sol_valid_s1 <= seq_sol_valid;
      if (seq_sol_valid) begin
        sol_mask_s1 <= seq_sol_mask;
        sol_pt_s1 <= seq_sol_pt;
        sol_first_s1 <= seq_sol_first;
        sol_last_s1 <= seq_sol_last;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_sol_valid) begin
      sol_g_s1 <= chan_g_rd_data;
      sol_z_s1 <= seq_sol_z;
      sol_xb_s1 <= seq_sol_xb;
      sol_lu_s1 <= seq_sol_lu;
    end
  end

  assign sol_erase_s1 = sol_pt_s1[BZ_PT_ERASE_BIT];
  assign sol_pass1_s1 = sol_pt_s1[BZ_PT_PASS1_BIT];

  // Valid through the front end
  reg [BZ_SOL_FRONT_LAT-2:0] sol_front_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_front_valid_q <= {(BZ_SOL_FRONT_LAT - 1) {1'b0}};
    end else begin
      sol_front_valid_q <= {sol_front_valid_q[BZ_SOL_FRONT_LAT-3:0], sol_valid_s1};
    end
  end

  assign sol_front_valid = sol_front_valid_q[BZ_SOL_FRONT_LAT-2];

  // q, pivot flags and valid through the back substitution
  wire [BZ_SOL_QX_W-1:0] sol_qexp_s;
  wire [BZ_NUSR-1:0] sol_piv_s;
  reg [BZ_SOL_BACK_LAT-1:0] sol_back_valid_q;
  wire sol_valid_s;

  bz_sol_hold #(
      .WIDTH(BZ_SOL_QX_W),
      .DEPTH(BZ_SOL_BACK_LAT)
  ) u_qexp_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(sol_ldl_valid),
      .hold_in(sol_ldl_qexp),
      .hold_out(sol_qexp_s)
  );

  bz_sol_hold #(
      .WIDTH(BZ_NUSR),
      .DEPTH(BZ_SOL_BACK_LAT)
  ) u_piv_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(sol_ldl_valid),
      .hold_in(sol_ldl_piv),
      .hold_out(sol_piv_s)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_back_valid_q <= {BZ_SOL_BACK_LAT{1'b0}};
    end else begin
      sol_back_valid_q <= {sol_back_valid_q[BZ_SOL_BACK_LAT-2:0], sol_ldl_valid};
    end
  end

  assign sol_valid_s = sol_back_valid_q[BZ_SOL_BACK_LAT-1];

  // Side band: mask, pass tag, first and last
  wire [CTRL_W-1:0] sol_ctrl_s;
  wire [BZ_NUSR-1:0] sol_mask_s = sol_ctrl_s[BZ_NUSR-1:0];
  wire [BZ_PT_W-1:0] sol_pt_s = sol_ctrl_s[BZ_NUSR+:BZ_PT_W];
  wire sol_first_s = sol_ctrl_s[CTRL_W-2];
  wire sol_last_s = sol_ctrl_s[CTRL_W-1];
  wire sol_erase_s = sol_pt_s[BZ_PT_ERASE_BIT];

  bz_sol_hold #(
      .WIDTH(CTRL_W),
      .DEPTH(CTRL_DLY)
  ) u_ctrl_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_in_valid(sol_valid_s1),
      .hold_in({sol_last_s1, sol_first_s1, sol_pt_s1, sol_mask_s1}),
      .hold_out(sol_ctrl_s)
  );

  // Outputs, e = sat(es 2^q, 18)
  reg [BZ_NUSR*BZ_TSUM_W-1:0] sol_tsum_q;
  reg [BZ_PT_W-1:0] sol_t_pt_q;

  generate
    for (u = 0; u < BZ_NUSR; u = u + 1) begin : g_out
      wire [BZ_SOL_QEXP_W-1:0] qexp = sol_qexp_s[u*BZ_SOL_QEXP_W+:BZ_SOL_QEXP_W];
      wire [BZ_MANT_W-1:0] es_re = sol_e_s[u*BZ_CPLX_W+:BZ_MANT_W];
      wire [BZ_MANT_W-1:0] es_im = sol_e_s[u*BZ_CPLX_W+BZ_MANT_W+:BZ_MANT_W];
      wire [47:0] wide_re = {{(48 - BZ_MANT_W) {es_re[BZ_MANT_W-1]}}, es_re} << qexp;
      wire [47:0] wide_im = {{(48 - BZ_MANT_W) {es_im[BZ_MANT_W-1]}}, es_im} << qexp;
      wire keep_t = sol_mask_s[u] && !sol_erase_s;
      wire [BZ_TSUM_W-1:0] t_ext = keep_t ? {{(BZ_TSUM_W - BZ_T_W) {1'b0}}, sol_t_s[u*BZ_T_W+:BZ_T_W]} :
          {BZ_TSUM_W{1'b0}};
      wire [BZ_TSUM_W-1:0] t_base = sol_first_s ? {BZ_TSUM_W{1'b0}} : sol_tsum_q[u*BZ_TSUM_W+:BZ_TSUM_W];

      always @(posedge clk) begin
        sol_e_data[u*BZ_CPLX_W+:BZ_CPLX_W] <= sol_mask_s[u] ?
            {sol_sat18(wide_im), sol_sat18(wide_re)} : {BZ_CPLX_W{1'b0}};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sol_tsum_q[u*BZ_TSUM_W+:BZ_TSUM_W] <= {BZ_TSUM_W{1'b0}};
        end else if (sol_valid_s) begin
          sol_tsum_q[u*BZ_TSUM_W+:BZ_TSUM_W] <= t_base + t_ext;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_e_valid <= 1'b0;
      sol_e_pt <= {BZ_PT_W{1'b0}};
      sol_e_first <= 1'b0;
      sol_e_last <= 1'b0;
      sol_t_valid <= 1'b0;
      sol_t_pt_q <= {BZ_PT_W{1'b0}};
      sol_ev_pivot <= {BZ_NUSR{1'b0}};
    end else begin
      sol_e_valid <= sol_valid_s;
      sol_e_pt <= sol_pt_s;
      sol_e_first <= sol_valid_s && sol_first_s;
      sol_e_last <= sol_valid_s && sol_last_s;
      sol_t_valid <= sol_valid_s && sol_last_s;
      if (sol_valid_s && sol_last_s) begin
        sol_t_pt_q <= sol_pt_s;
      end
      sol_ev_pivot <= (sol_valid_s && !sol_erase_s) ? (sol_piv_s & sol_mask_s) : {BZ_NUSR{1'b0}};
    end
  end

  assign sol_t_pt  = sol_t_pt_q;
  assign sol_t_sum = sol_tsum_q;

endmodule
