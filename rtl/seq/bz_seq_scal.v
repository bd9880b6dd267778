// Per-pass scalars of the four block contexts. Events queue a job per handle
// (Lu after dm_rho, IG and B after sol_t), and a job feeds one user operation per
// cycle into a fixed pipeline around the shared reciprocal. The pipeline never
// stalls, so a job is done when its last operation reaches the write stage.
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
  `include "bz_recip.vh"
  `include "bz_seq_defs.vh"

  localparam integer NSC = BZ_NCTX * BZ_NUSR;
  localparam integer IDX_W = BZ_HDL_W + 3;
  localparam integer EXP_W = 10;
  localparam integer PROD_W = 2 * BZ_FM_W;
  localparam integer RND_W = BZ_TSUM_W - 5;
  localparam integer LU_SH_W = PROD_W + 8;
  localparam integer SIDE_W = 2 + BZ_HDL_W + 3 + 1 + 2 + 2 + BZ_FM_W + EXP_W;
  localparam integer GM_KNEE_I = (1 << BZ_GAMMA_FRAC) - BZ_GAMMA_MIN;
  localparam [RND_W-1:0] GM_KNEE = GM_KNEE_I[RND_W-1:0];
  localparam signed [EXP_W-1:0] B_EMAX = BZ_B_EXP_MAX[EXP_W-1:0];
  localparam signed [EXP_W-1:0] LU_SH_MAX = LU_SH_W[EXP_W-1:0];
  localparam [1:0] JOB_LU = 2'd1;
  localparam [1:0] JOB_GM = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire sc_alloc_valid;
  input wire [BZ_HDL_W-1:0] sc_alloc_hdl;
  input wire [BZ_RHO_W-1:0] sc_alloc_noise;
  input wire [BZ_NCTX*2-1:0] sc_ctx_ncode;
  input wire [BZ_NCTX*2*BZ_NUSR-1:0] sc_ctx_mod;
  input wire [BZ_NCTX*BZ_RHO_W-1:0] sc_ctx_noise;
  input wire sol_t_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The handle and N code are all the scalars need of the pass tag
  input wire [BZ_PT_W-1:0] sol_t_pt;
  // verilator lint_on UNUSEDSIGNAL
  input wire [BZ_NUSR*BZ_TSUM_W-1:0] sol_t_sum;
  input wire dm_rho_valid;
  input wire [BZ_HDL_W-1:0] dm_rho_hdl;
  input wire [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;
  output wire [NSC*BZ_LU_W-1:0] sc_lu;
  output wire [NSC*BZ_F_W-1:0] sc_ig;
  output wire [NSC*BZ_F_W-1:0] sc_b;
  output wire [NSC*BZ_GAMMA_W-1:0] sc_gm;
  output wire [NSC*BZ_RHO_W-1:0] sc_rho;
  output reg sc_lu_done;
  output reg [BZ_HDL_W-1:0] sc_lu_done_hdl;
  output reg sc_gm_done;
  output reg [BZ_HDL_W-1:0] sc_gm_done_hdl;

  integer u;

  // Context scalars, written only by events of their own handle
  reg [NSC*BZ_LU_W-1:0] sc_lu_q;
  reg [NSC*BZ_F_W-1:0] sc_ig_q;
  reg [NSC*BZ_F_W-1:0] sc_b_q;
  reg [NSC*BZ_GAMMA_W-1:0] sc_gm_q;
  reg [NSC*BZ_RHO_W-1:0] sc_rho_q;

  // Gamma from the solver's sums
  reg sc_t_valid_s1;
  reg [BZ_HDL_W-1:0] sc_t_hdl_s1;
  reg [1:0] sc_t_ncode_s1;
  reg [BZ_NUSR*BZ_TSUM_W-1:0] sc_t_sum_s1;
  reg sc_t_valid_s2;
  reg [BZ_HDL_W-1:0] sc_t_hdl_s2;
  reg [BZ_NUSR*RND_W-1:0] sc_t_rnd_s2;
  reg [BZ_NUSR*BZ_GAMMA_W-1:0] sc_t_gm;
  // verilator lint_off UNUSEDSIGNAL
  // Only differences below 2^17 are stored, the rest take the floor of 128
  reg [RND_W-1:0] sc_t_diff;
  // The rounded sum of N values of t stays below 2^21
  reg [BZ_TSUM_W:0] sc_t_wide;
  // verilator lint_on UNUSEDSIGNAL
  reg [BZ_NUSR*RND_W-1:0] sc_t_rnd;
  reg [BZ_TSUM_W-1:0] sc_t_one;
  reg [BZ_TSUM_W-1:0] sc_t_sh;

  // Job queue
  reg [BZ_NCTX-1:0] sc_lu_req_q;
  reg [BZ_NCTX-1:0] sc_gm_req_q;
  reg [1:0] sc_job_q;
  reg [BZ_HDL_W-1:0] sc_job_hdl_q;
  reg [3:0] sc_job_cnt_q;
  reg [BZ_NCTX-1:0] sc_lu_req_d;
  reg [BZ_NCTX-1:0] sc_gm_req_d;
  reg [1:0] sc_job_pick;
  reg [BZ_HDL_W-1:0] sc_hdl_pick;
  wire sc_op_go;
  wire sc_op_last;
  wire [1:0] sc_op_kind;
  wire [IDX_W-1:0] sc_op_idx;

  // Operand fetch and the steps in front of the reciprocal
  reg sc_valid_s1;
  reg [1:0] sc_kind_s1;
  reg [IDX_W-1:0] sc_idx_s1;
  reg sc_last_s1;
  reg [1:0] sc_ncode_s1;
  reg [1:0] sc_mod_s1;
  reg [BZ_RHO_W-1:0] sc_noise_s1;
  reg [BZ_RHO_W-1:0] sc_rho_s1;
  reg [BZ_GAMMA_W-1:0] sc_gm_s1;

  reg sc_valid_s2;
  reg [1:0] sc_kind_s2;
  reg [IDX_W-1:0] sc_idx_s2;
  reg sc_last_s2;
  reg [1:0] sc_ncode_s2;
  reg [1:0] sc_mod_s2;
  reg [BZ_RHO_W-1:0] sc_noise_s2;
  reg [2*BZ_RHO_W-1:0] sc_rhosq_s2;
  reg [BZ_GAMMA_W-1:0] sc_gm_s2;

  reg sc_valid_s3;
  reg [1:0] sc_kind_s3;
  reg [IDX_W-1:0] sc_idx_s3;
  reg sc_last_s3;
  reg [1:0] sc_ncode_s3;
  reg [1:0] sc_mod_s3;
  reg [BZ_RHO_W-1:0] sc_noise_s3;
  reg [BZ_FM_W-1:0] sc_q_s3;
  reg [BZ_FM_W-1:0] sc_gc_s3;
  reg [BZ_GAMMA_W-1:0] sc_gm_s3;
  wire [BZ_FM_W-1:0] sc_rhosq_rnd;
  wire [BZ_GAMMA_W:0] sc_gc_full;

  reg sc_valid_s4;
  reg [1:0] sc_kind_s4;
  reg [IDX_W-1:0] sc_idx_s4;
  reg sc_last_s4;
  reg [1:0] sc_ncode_s4;
  reg [1:0] sc_mod_s4;
  reg [BZ_RHO_W-1:0] sc_noise_s4;
  reg [BZ_FM_W-1:0] sc_q_s4;
  reg [PROD_W-1:0] sc_qgc_s4;
  reg [BZ_GAMMA_W-1:0] sc_gm_s4;

  reg sc_valid_s5;
  reg [1:0] sc_kind_s5;
  reg [IDX_W-1:0] sc_idx_s5;
  reg sc_last_s5;
  reg [1:0] sc_ncode_s5;
  reg [1:0] sc_mod_s5;
  reg [BZ_RHO_W-1:0] sc_noise_s5;
  reg [PROD_W-1:0] sc_x_s5;
  reg [5:0] sc_xlen_s5;
  reg signed [EXP_W-1:0] sc_xe_s5;
  reg [BZ_GAMMA_W-1:0] sc_gm_s5;
  reg [5:0] sc_gmlen_s5;
  reg [PROD_W-1:0] sc_x_sel;
  // verilator lint_off UNUSEDSIGNAL
  // Exponents of reciprocal operands lie within 8 bits
  wire signed [EXP_W-1:0] sc_xn_e;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [EXP_W-1:0] sc_xe_sel;

  reg sc_valid_s6;
  reg [1:0] sc_kind_s6;
  reg [IDX_W-1:0] sc_idx_s6;
  reg sc_last_s6;
  reg [1:0] sc_ncode_s6;
  reg [1:0] sc_mod_s6;
  reg [BZ_RHO_W-1:0] sc_noise_s6;
  reg [BZ_FM_W-1:0] sc_m_s6;
  reg [BZ_FE_W-1:0] sc_e_s6;
  reg [BZ_FM_W-1:0] sc_gmn_m_s6;
  reg signed [EXP_W-1:0] sc_gmn_e_s6;

  // Sideband beside the reciprocal
  reg [BZ_RECIP_LAT*SIDE_W-1:0] sc_side_q;
  wire [SIDE_W-1:0] sc_side_in;
  wire [SIDE_W-1:0] sc_side_out;
  wire [1:0] sc_kind_r0;
  wire [IDX_W-1:0] sc_idx_r0;
  wire sc_last_r0;
  wire [1:0] sc_ncode_r0;
  wire [1:0] sc_mod_r0;
  wire [BZ_FM_W-1:0] sc_mul_a_r0;
  wire signed [EXP_W-1:0] sc_gmn_e_r0;
  wire sc_valid_r0;
  wire [BZ_FM_W-1:0] sc_rm_r0;
  wire [BZ_FE_W-1:0] sc_re_r0;
  wire signed [EXP_W-1:0] sc_re_ext;
  reg [BZ_FM_W-1:0] sc_mul_a_s6;

  // Steps behind the reciprocal
  reg sc_valid_r1;
  reg [1:0] sc_kind_r1;
  reg [IDX_W-1:0] sc_idx_r1;
  reg sc_last_r1;
  reg [1:0] sc_ncode_r1;
  reg [1:0] sc_mod_r1;
  reg [PROD_W-1:0] sc_p_r1;
  reg signed [EXP_W-1:0] sc_pe_r1;
  reg [BZ_FM_W-1:0] sc_rm_r1;
  reg signed [EXP_W-1:0] sc_re_r1;

  reg sc_valid_r2;
  reg [1:0] sc_kind_r2;
  reg [IDX_W-1:0] sc_idx_r2;
  reg sc_last_r2;
  reg [1:0] sc_mod_r2;
  reg [LU_SH_W-1:0] sc_y_r2;
  reg sc_sat_r2;
  reg [BZ_FM_W-1:0] sc_m_r2;
  reg signed [EXP_W-1:0] sc_e_r2;
  reg signed [EXP_W-1:0] sc_lush_r1;
  wire [BZ_FM_W-1:0] sc_pn_m;
  wire signed [EXP_W-1:0] sc_pn_e;

  reg sc_valid_r3;
  reg [1:0] sc_kind_r3;
  reg [IDX_W-1:0] sc_idx_r3;
  reg sc_last_r3;
  reg [LU_SH_W-1:0] sc_y_r3;
  reg sc_sat_r3;
  reg [PROD_W-1:0] sc_p_r3;
  reg [BZ_FM_W-1:0] sc_m_r3;
  reg signed [EXP_W-1:0] sc_e_r3;
  reg [BZ_FM_W-1:0] sc_bc_m;
  reg signed [EXP_W-1:0] sc_bc_e;

  reg sc_valid_r4;
  reg [1:0] sc_kind_r4;
  reg [IDX_W-1:0] sc_idx_r4;
  reg sc_last_r4;
  reg [BZ_LU_W-1:0] sc_lu_r4;
  reg [BZ_FM_W-1:0] sc_m_r4;
  reg signed [EXP_W-1:0] sc_e_r4;
  wire [BZ_FM_W-1:0] sc_p3n_m;
  wire signed [EXP_W-1:0] sc_p3n_e;
  wire [BZ_F_W-1:0] sc_b_wr;

  function [5:0] bitlen34;
    input [PROD_W-1:0] x;
    integer i;
    begin
      bitlen34 = 6'd0;
      for (i = 0; i < PROD_W; i = i + 1) begin
        if (x[i]) begin
          bitlen34 = i[5:0] + 6'd1;
        end
      end
    end
  endfunction

  // Normalize shift: bit length 17 moves nothing
  function [BZ_FM_W-1:0] norm_m;
    input [PROD_W-1:0] x;
    input [5:0] len;
    // verilator lint_off UNUSEDSIGNAL
    // The normalized mantissa is the low 17 bits of the shifted operand
    reg [PROD_W-1:0] shifted;
    // verilator lint_on UNUSEDSIGNAL
    begin
      if (len > 6'd17) begin
        shifted = x >> (len - 6'd17);
      end else begin
        shifted = x << (6'd17 - len);
      end
      norm_m = shifted[BZ_FM_W-1:0];
    end
  endfunction

  assign sc_lu  = sc_lu_q;
  assign sc_ig  = sc_ig_q;
  assign sc_b   = sc_b_q;
  assign sc_gm  = sc_gm_q;
  assign sc_rho = sc_rho_q;

  // Gamma, rnd(T, n) then the floor at 128
  always @(*) begin
    sc_t_one  = {{(BZ_TSUM_W - 1) {1'b0}}, 1'b1} << (5 + sc_t_ncode_s1);
    sc_t_sh   = {{(BZ_TSUM_W - 3) {1'b0}}, 3'd6} + {{(BZ_TSUM_W - 2) {1'b0}}, sc_t_ncode_s1};
    sc_t_rnd  = {(BZ_NUSR * RND_W) {1'b0}};
    sc_t_wide = {(BZ_TSUM_W + 1) {1'b0}};
    for (u = 0; u < BZ_NUSR; u = u + 1) begin
      sc_t_wide = ({1'b0, sc_t_sum_s1[u*BZ_TSUM_W+:BZ_TSUM_W]} + {1'b0, sc_t_one}) >> sc_t_sh;
      sc_t_rnd[u*RND_W+:RND_W] = sc_t_wide[RND_W-1:0];
    end
  end

  always @(*) begin
    sc_t_gm   = {(BZ_NUSR * BZ_GAMMA_W) {1'b0}};
    sc_t_diff = {RND_W{1'b0}};
    for (u = 0; u < BZ_NUSR; u = u + 1) begin
      sc_t_diff = (1 << BZ_GAMMA_FRAC) - sc_t_rnd_s2[u*RND_W+:RND_W];
      if (sc_t_rnd_s2[u*RND_W+:RND_W] >= GM_KNEE) begin
        sc_t_gm[u*BZ_GAMMA_W+:BZ_GAMMA_W] = BZ_GAMMA_MIN[BZ_GAMMA_W-1:0];
      end else begin
        sc_t_gm[u*BZ_GAMMA_W+:BZ_GAMMA_W] = sc_t_diff[BZ_GAMMA_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_t_valid_s1 <= 1'b0;
      sc_t_valid_s2 <= 1'b0;
    end else begin
      sc_t_valid_s1 <= sol_t_valid;
      sc_t_valid_s2 <= sc_t_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (sol_t_valid) begin
      sc_t_hdl_s1   <= sol_t_pt[BZ_PT_HDL_LSB+:BZ_HDL_W];
      sc_t_ncode_s1 <= sol_t_pt[BZ_PT_NCODE_LSB+:2];
      sc_t_sum_s1   <= sol_t_sum;
    end
    if (sc_t_valid_s1) begin
      sc_t_hdl_s2 <= sc_t_hdl_s1;
      for (u = 0; u < BZ_NUSR; u = u + 1) begin
        sc_t_rnd_s2[u*RND_W+:RND_W] <= sc_t_rnd[u*RND_W+:RND_W];
      end
    end
  end

  // Context scalars
  always @(posedge clk) begin
    if (sc_alloc_valid) begin
      for (u = 0; u < BZ_NUSR; u = u + 1) begin
        sc_lu_q[(sc_alloc_hdl*BZ_NUSR+u)*BZ_LU_W+:BZ_LU_W] <= {8'd0, sc_alloc_noise};
        sc_rho_q[(sc_alloc_hdl*BZ_NUSR+u)*BZ_RHO_W+:BZ_RHO_W] <= {BZ_RHO_W{1'b0}};
      end
    end
    if (dm_rho_valid) begin
      sc_rho_q[dm_rho_hdl*BZ_NUSR*BZ_RHO_W+:BZ_NUSR*BZ_RHO_W] <= dm_rho;
    end
    if (sc_t_valid_s2) begin
      sc_gm_q[sc_t_hdl_s2*BZ_NUSR*BZ_GAMMA_W+:BZ_NUSR*BZ_GAMMA_W] <= sc_t_gm;
    end
    if (sc_valid_r4) begin
      case (sc_kind_r4)
        SEQ_OP_LU: sc_lu_q[sc_idx_r4*BZ_LU_W+:BZ_LU_W] <= sc_lu_r4;
        SEQ_OP_IG: sc_ig_q[sc_idx_r4*BZ_F_W+:BZ_F_W] <= {sc_e_r4[BZ_FE_W-1:0], sc_m_r4};
        default:   sc_b_q[sc_idx_r4*BZ_F_W+:BZ_F_W] <= sc_b_wr;
      endcase
    end
  end

  // B saturates at 131071 * 2^-3
  assign sc_b_wr = (sc_e_r4 > B_EMAX) ? {BZ_B_EXP_MAX[BZ_FE_W-1:0], SEQ_B_CLAMP_M} :
                                               {sc_e_r4[BZ_FE_W-1:0], sc_m_r4};

  // Job queue
  always @(*) begin
    sc_lu_req_d = sc_lu_req_q;
    sc_gm_req_d = sc_gm_req_q;
    sc_job_pick = 2'd0;
    sc_hdl_pick = {BZ_HDL_W{1'b0}};
    if (sc_job_q == 2'd0) begin
      for (u = BZ_NCTX - 1; u >= 0; u = u - 1) begin
        if (sc_lu_req_q[u]) begin
          sc_job_pick = JOB_LU;
          sc_hdl_pick = u[BZ_HDL_W-1:0];
        end
      end
      for (u = BZ_NCTX - 1; u >= 0; u = u - 1) begin
        if (sc_gm_req_q[u]) begin
          sc_job_pick = JOB_GM;
          sc_hdl_pick = u[BZ_HDL_W-1:0];
        end
      end
      if (sc_job_pick == JOB_LU) begin
        sc_lu_req_d[sc_hdl_pick] = 1'b0;
      end
      if (sc_job_pick == JOB_GM) begin
        sc_gm_req_d[sc_hdl_pick] = 1'b0;
      end
    end
    if (dm_rho_valid) begin
      sc_lu_req_d[dm_rho_hdl] = 1'b1;
    end
    if (sc_t_valid_s2) begin
      sc_gm_req_d[sc_t_hdl_s2] = 1'b1;
    end
  end

  assign sc_op_go   = (sc_job_q != 2'd0);
  assign sc_op_kind = (sc_job_q == JOB_LU) ? SEQ_OP_LU : (sc_job_cnt_q[3] ? SEQ_OP_B : SEQ_OP_IG);
  assign sc_op_last = (sc_job_q == JOB_LU) ? (sc_job_cnt_q == 4'd7) : (sc_job_cnt_q == 4'd15);
  assign sc_op_idx  = {sc_job_hdl_q, sc_job_cnt_q[2:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_lu_req_q  <= {BZ_NCTX{1'b0}};
      sc_gm_req_q  <= {BZ_NCTX{1'b0}};
      sc_job_q     <= 2'd0;
      sc_job_hdl_q <= {BZ_HDL_W{1'b0}};
      sc_job_cnt_q <= 4'd0;
    end else begin
      sc_lu_req_q <= sc_lu_req_d;
      sc_gm_req_q <= sc_gm_req_d;
      if (sc_op_go) begin
        sc_job_cnt_q <= sc_job_cnt_q + 4'd1;
        if (sc_op_last) begin
          sc_job_q <= 2'd0;
        end
      end else begin
        sc_job_q     <= sc_job_pick;
        sc_job_hdl_q <= sc_hdl_pick;
        sc_job_cnt_q <= 4'd0;
      end
    end
  end

  // Valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_s1 <= 1'b0;
      sc_valid_s2 <= 1'b0;
      sc_valid_s3 <= 1'b0;
      sc_valid_s4 <= 1'b0;
      sc_valid_s5 <= 1'b0;
      sc_valid_s6 <= 1'b0;
      sc_valid_r1 <= 1'b0;
      sc_valid_r2 <= 1'b0;
      sc_valid_r3 <= 1'b0;
      sc_valid_r4 <= 1'b0;
      sc_lu_done <= 1'b0;
      sc_lu_done_hdl <= {BZ_HDL_W{1'b0}};
      sc_gm_done <= 1'b0;
      sc_gm_done_hdl <= {BZ_HDL_W{1'b0}};
    end else begin
      sc_valid_s1 <= sc_op_go;
      sc_valid_s2 <= sc_valid_s1;
      sc_valid_s3 <= sc_valid_s2;
      sc_valid_s4 <= sc_valid_s3;
      sc_valid_s5 <= sc_valid_s4;
      sc_valid_s6 <= sc_valid_s5;
      sc_valid_r1 <= sc_valid_r0;
      sc_valid_r2 <= sc_valid_r1;
      sc_valid_r3 <= sc_valid_r2;
      sc_valid_r4 <= sc_valid_r3;
      sc_lu_done <= sc_valid_r4 && sc_last_r4 && (sc_kind_r4 == SEQ_OP_LU);
      sc_gm_done <= sc_valid_r4 && sc_last_r4 && (sc_kind_r4 == SEQ_OP_B);
      sc_lu_done_hdl <= sc_idx_r4[IDX_W-1:3];
      sc_gm_done_hdl <= sc_idx_r4[IDX_W-1:3];
    end
  end

  // Operand fetch
  always @(posedge clk) begin
    sc_kind_s1  <= sc_op_kind;
    sc_idx_s1   <= sc_op_idx;
    sc_last_s1  <= sc_op_last;
    sc_ncode_s1 <= sc_ctx_ncode[sc_job_hdl_q*2+:2];
    sc_mod_s1   <= sc_ctx_mod[sc_op_idx*2+:2];
    sc_noise_s1 <= sc_ctx_noise[sc_job_hdl_q*BZ_RHO_W+:BZ_RHO_W];
    sc_rho_s1   <= sc_rho_q[sc_op_idx*BZ_RHO_W+:BZ_RHO_W];
    sc_gm_s1    <= sc_gm_q[sc_op_idx*BZ_GAMMA_W+:BZ_GAMMA_W];
  end

  // rho^2
  always @(posedge clk) begin
    sc_kind_s2  <= sc_kind_s1;
    sc_idx_s2   <= sc_idx_s1;
    sc_last_s2  <= sc_last_s1;
    sc_ncode_s2 <= sc_ncode_s1;
    sc_mod_s2   <= sc_mod_s1;
    sc_noise_s2 <= sc_noise_s1;
    sc_rhosq_s2 <= sc_rho_s1 * sc_rho_s1;
    sc_gm_s2    <= sc_gm_s1;
  end

  // Q = 2^16 - rnd(rho^2, 16), Gc = max(1, 2^17 - Gm)
  assign sc_rhosq_rnd = {1'b0, sc_rhosq_s2[2*BZ_RHO_W-1:BZ_RHO_W]} + {16'd0, sc_rhosq_s2[BZ_RHO_W-1]};
  assign sc_gc_full = (19'd1 << BZ_GAMMA_FRAC) - {1'b0, sc_gm_s2};

  always @(posedge clk) begin
    sc_kind_s3  <= sc_kind_s2;
    sc_idx_s3   <= sc_idx_s2;
    sc_last_s3  <= sc_last_s2;
    sc_ncode_s3 <= sc_ncode_s2;
    sc_mod_s3   <= sc_mod_s2;
    sc_noise_s3 <= sc_noise_s2;
    sc_q_s3     <= 17'h10000 - sc_rhosq_rnd;
    sc_gc_s3    <= (sc_gc_full == 19'd0) ? 17'd1 : sc_gc_full[BZ_FM_W-1:0];
    sc_gm_s3    <= sc_gm_s2;
  end

  // Q * Gc
  always @(posedge clk) begin
    sc_kind_s4  <= sc_kind_s3;
    sc_idx_s4   <= sc_idx_s3;
    sc_last_s4  <= sc_last_s3;
    sc_ncode_s4 <= sc_ncode_s3;
    sc_mod_s4   <= sc_mod_s3;
    sc_noise_s4 <= sc_noise_s3;
    sc_q_s4     <= sc_q_s3;
    sc_qgc_s4   <= sc_q_s3 * sc_gc_s3;
    sc_gm_s4    <= sc_gm_s3;
  end

  // Reciprocal operand and its bit length
  always @(*) begin
    case (sc_kind_s4)
      SEQ_OP_LU: begin
        sc_x_sel  = {{(PROD_W - BZ_FM_W) {1'b0}}, sc_q_s4};
        sc_xe_sel = SEQ_Q_EXP[EXP_W-1:0];
      end
      SEQ_OP_IG: begin
        sc_x_sel  = {{(PROD_W - BZ_GAMMA_W) {1'b0}}, sc_gm_s4};
        sc_xe_sel = SEQ_GM_EXP[EXP_W-1:0];
      end
      default: begin
        sc_x_sel  = sc_qgc_s4;
        sc_xe_sel = SEQ_D_EXP[EXP_W-1:0];
      end
    endcase
  end

  always @(posedge clk) begin
    sc_kind_s5  <= sc_kind_s4;
    sc_idx_s5   <= sc_idx_s4;
    sc_last_s5  <= sc_last_s4;
    sc_ncode_s5 <= sc_ncode_s4;
    sc_mod_s5   <= sc_mod_s4;
    sc_noise_s5 <= sc_noise_s4;
    sc_x_s5     <= sc_x_sel;
    sc_xlen_s5  <= bitlen34(sc_x_sel);
    sc_xe_s5    <= sc_xe_sel;
    sc_gm_s5    <= sc_gm_s4;
    sc_gmlen_s5 <= bitlen34({{(PROD_W - BZ_GAMMA_W) {1'b0}}, sc_gm_s4});
  end

  // norm()
  assign sc_xn_e = sc_xe_s5 + $signed({4'd0, sc_xlen_s5}) - 10'sd17;

  always @(posedge clk) begin
    sc_kind_s6  <= sc_kind_s5;
    sc_idx_s6   <= sc_idx_s5;
    sc_last_s6  <= sc_last_s5;
    sc_ncode_s6 <= sc_ncode_s5;
    sc_mod_s6   <= sc_mod_s5;
    sc_noise_s6 <= sc_noise_s5;
    sc_m_s6     <= norm_m(sc_x_s5, sc_xlen_s5);
    sc_e_s6     <= sc_xn_e[BZ_FE_W-1:0];
    sc_gmn_m_s6 <= norm_m({{(PROD_W - BZ_GAMMA_W) {1'b0}}, sc_gm_s5}, sc_gmlen_s5);
    sc_gmn_e_s6 <= SEQ_GM_EXP[EXP_W-1:0] + $signed({4'd0, sc_gmlen_s5}) - 10'sd17;
  end

  bz_recip u_recip (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcp_in_valid (sc_valid_s6),
      .rcp_in_m     (sc_m_s6),
      .rcp_in_e     (sc_e_s6),
      .rcp_out_valid(sc_valid_r0),
      .rcp_out_m    (sc_rm_r0),
      .rcp_out_e    (sc_re_r0)
  );

  // Second factor: noise_var for Lu, sqrt 2 for IG at N = 128, Gm for B. It is
  // chosen before the sideband, so the product starts from a register.
  always @(*) begin
    case (sc_kind_s6)
      SEQ_OP_LU: sc_mul_a_s6 = {1'b0, sc_noise_s6};
      SEQ_OP_IG: sc_mul_a_s6 = SEQ_SQRT2_M;
      default:   sc_mul_a_s6 = sc_gmn_m_s6;
    endcase
  end

  assign sc_side_in = {
    sc_kind_s6, sc_idx_s6, sc_last_s6, sc_ncode_s6, sc_mod_s6, sc_mul_a_s6, sc_gmn_e_s6
  };

  always @(posedge clk) begin
    sc_side_q <= {sc_side_q[(BZ_RECIP_LAT-1)*SIDE_W-1:0], sc_side_in};
  end

  assign sc_side_out = sc_side_q[(BZ_RECIP_LAT-1)*SIDE_W+:SIDE_W];
  assign {sc_kind_r0, sc_idx_r0, sc_last_r0, sc_ncode_r0, sc_mod_r0, sc_mul_a_r0, sc_gmn_e_r0} =
      sc_side_out;
  assign sc_re_ext = {{(EXP_W - BZ_FE_W) {sc_re_r0[BZ_FE_W-1]}}, sc_re_r0};

  always @(posedge clk) begin
    sc_kind_r1  <= sc_kind_r0;
    sc_idx_r1   <= sc_idx_r0;
    sc_last_r1  <= sc_last_r0;
    sc_ncode_r1 <= sc_ncode_r0;
    sc_mod_r1   <= sc_mod_r0;
    sc_p_r1     <= sc_mul_a_r0 * sc_rm_r0;
    sc_rm_r1    <= sc_rm_r0;
    sc_re_r1    <= sc_re_ext;
    sc_lush_r1  <= 10'sd7 - sc_re_ext;
    case (sc_kind_r0)
      SEQ_OP_LU: sc_pe_r1 <= sc_re_ext;
      SEQ_OP_IG: sc_pe_r1 <= sc_re_ext + SEQ_SQRT2_E[EXP_W-1:0];
      default:   sc_pe_r1 <= sc_re_ext + sc_gmn_e_r0;
    endcase
  end

  // Lu = usat(rnd(noise_var * m, -e), 24) is formed as ((P * 2^(1-f)) + 1) / 2
  assign sc_pn_m  = sc_p_r1[PROD_W-1] ? sc_p_r1[PROD_W-1:PROD_W-BZ_FM_W] :
                                        sc_p_r1[PROD_W-2:PROD_W-BZ_FM_W-1];
  assign sc_pn_e = sc_pe_r1 + (sc_p_r1[PROD_W-1] ? 10'sd17 : 10'sd16);

  always @(posedge clk) begin
    sc_kind_r2 <= sc_kind_r1;
    sc_idx_r2  <= sc_idx_r1;
    sc_last_r2 <= sc_last_r1;
    sc_mod_r2  <= sc_mod_r1;
    sc_sat_r2  <= (sc_lush_r1 < 0);
    if (sc_lush_r1 < 0 || sc_lush_r1 > LU_SH_MAX) begin
      sc_y_r2 <= {LU_SH_W{1'b0}};
    end else begin
      sc_y_r2 <= {sc_p_r1, 8'd0} >> sc_lush_r1;
    end
    if (sc_kind_r1 == SEQ_OP_IG && sc_ncode_r1 != BZ_N128) begin
      sc_m_r2 <= sc_rm_r1;
      sc_e_r2 <= sc_re_r1;
    end else begin
      sc_m_r2 <= sc_pn_m;
      sc_e_r2 <= sc_pn_e;
    end
  end

  // Constant of B
  always @(*) begin
    case (sc_mod_r2)
      BZ_MOD_QPSK: begin
        sc_bc_m = SEQ_BCONST_M0;
        sc_bc_e = SEQ_BCONST_E0[EXP_W-1:0];
      end
      BZ_MOD_16Q: begin
        sc_bc_m = SEQ_BCONST_M1;
        sc_bc_e = SEQ_BCONST_E1[EXP_W-1:0];
      end
      BZ_MOD_64Q: begin
        sc_bc_m = SEQ_BCONST_M2;
        sc_bc_e = SEQ_BCONST_E2[EXP_W-1:0];
      end
      default: begin
        sc_bc_m = SEQ_BCONST_M3;
        sc_bc_e = SEQ_BCONST_E3[EXP_W-1:0];
      end
    endcase
  end

  always @(posedge clk) begin
    sc_kind_r3 <= sc_kind_r2;
    sc_idx_r3  <= sc_idx_r2;
    sc_last_r3 <= sc_last_r2;
    sc_y_r3    <= (sc_y_r2 + {{(LU_SH_W - 1) {1'b0}}, 1'b1}) >> 1;
    sc_sat_r3  <= sc_sat_r2;
    sc_p_r3    <= sc_m_r2 * sc_bc_m;
    sc_m_r3    <= sc_m_r2;
    sc_e_r3    <= (sc_kind_r2 == SEQ_OP_B) ? sc_e_r2 + sc_bc_e : sc_e_r2;
  end

  assign sc_p3n_m = sc_p_r3[PROD_W-1] ? sc_p_r3[PROD_W-1:PROD_W-BZ_FM_W] :
                                        sc_p_r3[PROD_W-2:PROD_W-BZ_FM_W-1];
  assign sc_p3n_e = sc_e_r3 + (sc_p_r3[PROD_W-1] ? 10'sd17 : 10'sd16);

  always @(posedge clk) begin
    sc_kind_r4 <= sc_kind_r3;
    sc_idx_r4  <= sc_idx_r3;
    sc_last_r4 <= sc_last_r3;
    if (sc_sat_r3 || sc_y_r3 >= (1 << BZ_LU_W)) begin
      sc_lu_r4 <= {BZ_LU_W{1'b1}};
    end else begin
      sc_lu_r4 <= sc_y_r3[BZ_LU_W-1:0];
    end
    if (sc_kind_r3 == SEQ_OP_B) begin
      sc_m_r4 <= sc_p3n_m;
      sc_e_r4 <= sc_p3n_e;
    end else begin
      sc_m_r4 <= sc_m_r3;
      sc_e_r4 <= sc_e_r3;
    end
  end

endmodule
