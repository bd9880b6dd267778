// Per-pass scalars of the four block contexts. Eight lanes, one per user, run
// in lockstep: the solver's sums start IG and B of a pass at once, and the
// demapper's rho starts the next pass's loading. Each lane's reciprocal takes
// one operation per cycle, IG and B in the two cycles after the sums arrive
// and Lu in any other, and this module carries which operation each stage
// holds and writes the results into the context registers.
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
  localparam integer OP_STAGES = 9;
  localparam integer M1_STAGE = BZ_RECIP_LAT + 1;
  localparam integer M0_STAGE = M1_STAGE - 1;
  localparam integer WR_STAGE = M1_STAGE + 1;
  localparam integer LU_WR_STAGE = WR_STAGE + 2;
  localparam [BZ_FM_W-1:0] Q_ONE = 17'h10000;

  input wire clk;
  input wire rst_n;
  input wire sc_alloc_valid;
  input wire [BZ_HDL_W-1:0] sc_alloc_hdl;
  input wire [BZ_RHO_W-1:0] sc_alloc_noise;
  // verilator lint_off UNUSEDSIGNAL
  // N comes with the solver's sums
  input wire [BZ_NCTX*2-1:0] sc_ctx_ncode;
  // verilator lint_on UNUSEDSIGNAL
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
  reg [NSC*BZ_FM_W-1:0] sc_q_q;

  // Job starts
  wire [BZ_HDL_W-1:0] sc_t_hdl;
  wire [1:0] sc_t_ncode;
  reg sc_t_valid_s1;
  reg sc_t_valid_s2;
  reg [BZ_HDL_W-1:0] sc_t_hdl_s1;
  reg [BZ_HDL_W-1:0] sc_t_hdl_s2;
  reg sc_t_n128_s1;
  reg sc_t_n128_s2;
  reg sc_rho_valid_s1;
  reg sc_rho_valid_s2;
  reg sc_rho_valid_s3;
  reg [BZ_HDL_W-1:0] sc_rho_hdl_s1;
  reg [BZ_HDL_W-1:0] sc_rho_hdl_s2;
  reg [BZ_HDL_W-1:0] sc_rho_hdl_s3;
  reg sc_lu_pend_q;
  reg [BZ_HDL_W-1:0] sc_lu_hdl_q;
  reg [BZ_RHO_W-1:0] sc_noise_q;
  wire sc_lu_go;

  // Reciprocal issue and the op stages behind it
  wire sc_issue;
  wire [1:0] sc_issue_kind;
  wire [BZ_HDL_W-1:0] sc_issue_hdl;
  wire sc_issue_n128;
  reg [OP_STAGES-1:0] sc_op_valid_q;
  reg [OP_STAGES*2-1:0] sc_op_kind_q;
  reg [OP_STAGES*BZ_HDL_W-1:0] sc_op_hdl_q;
  reg [OP_STAGES-1:0] sc_op_n128_q;
  wire sc_m0_valid;
  wire [1:0] sc_m0_kind;
  wire sc_m1_valid;
  wire [1:0] sc_m1_kind;
  wire sc_wr_valid;
  wire [1:0] sc_wr_kind;
  wire [BZ_HDL_W-1:0] sc_wr_hdl;
  wire sc_wr_n128;
  wire sc_lu_valid_s7;
  wire sc_lu_valid_s8;
  wire sc_lu_wr;
  wire [BZ_HDL_W-1:0] sc_lu_wr_hdl;

  // Lane results
  wire [BZ_NUSR*BZ_GAMMA_W-1:0] sc_ln_gm;
  wire [BZ_NUSR*BZ_FM_W-1:0] sc_ln_q;
  wire [BZ_NUSR*BZ_F_W-1:0] sc_ln_ig;
  wire [BZ_NUSR*BZ_F_W-1:0] sc_ln_b;
  wire [BZ_NUSR*BZ_LU_W-1:0] sc_ln_lu;

  assign sc_lu = sc_lu_q;
  assign sc_ig = sc_ig_q;
  assign sc_b = sc_b_q;
  assign sc_gm = sc_gm_q;
  assign sc_rho = sc_rho_q;

  assign sc_t_hdl = sol_t_pt[BZ_PT_HDL_LSB+:BZ_HDL_W];
  assign sc_t_ncode = sol_t_pt[BZ_PT_NCODE_LSB+:2];

  // Job starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_t_valid_s1   <= 1'b0;
      sc_t_valid_s2   <= 1'b0;
      sc_rho_valid_s1 <= 1'b0;
      sc_rho_valid_s2 <= 1'b0;
      sc_rho_valid_s3 <= 1'b0;
      sc_lu_pend_q    <= 1'b0;
      sc_t_hdl_s1     <= {BZ_HDL_W{1'b0}};
      sc_t_n128_s1    <= 1'b0;
      sc_t_hdl_s2     <= {BZ_HDL_W{1'b0}};
      sc_t_n128_s2    <= 1'b0;
      sc_rho_hdl_s1   <= {BZ_HDL_W{1'b0}};
      sc_rho_hdl_s2   <= {BZ_HDL_W{1'b0}};
      sc_rho_hdl_s3   <= {BZ_HDL_W{1'b0}};
      sc_lu_hdl_q     <= {BZ_HDL_W{1'b0}};
    end else begin
      sc_t_valid_s1   <= sol_t_valid;
      sc_t_valid_s2   <= sc_t_valid_s1;
      sc_rho_valid_s1 <= dm_rho_valid;
      sc_rho_valid_s2 <= sc_rho_valid_s1;
      sc_rho_valid_s3 <= sc_rho_valid_s2;
      if (sc_rho_valid_s3) begin
        sc_lu_pend_q <= 1'b1;
      end else if (sc_lu_go) begin
        sc_lu_pend_q <= 1'b0;
      end
      sc_t_hdl_s1   <= sc_t_hdl;
      sc_t_n128_s1  <= (sc_t_ncode == BZ_N128);
      sc_t_hdl_s2   <= sc_t_hdl_s1;
      sc_t_n128_s2  <= sc_t_n128_s1;
      sc_rho_hdl_s1 <= dm_rho_hdl;
      sc_rho_hdl_s2 <= sc_rho_hdl_s1;
      sc_rho_hdl_s3 <= sc_rho_hdl_s2;
      if (sc_rho_valid_s3) begin
        sc_lu_hdl_q <= sc_rho_hdl_s3;
      end
    end
  end

  always @(posedge clk) begin
    if (sc_lu_go) begin
      sc_noise_q <= sc_ctx_noise[sc_lu_hdl_q*BZ_RHO_W+:BZ_RHO_W];
    end
  end

  // IG and B own the reciprocals in the two cycles after the sums, and a
  // waiting Lu takes the next free cycle
  assign sc_lu_go = sc_lu_pend_q && !sc_t_valid_s1 && !sc_t_valid_s2;
  assign sc_issue = sc_t_valid_s1 || sc_t_valid_s2 || sc_lu_go;
  assign sc_issue_kind = sc_t_valid_s1 ? SEQ_OP_IG : (sc_t_valid_s2 ? SEQ_OP_B : SEQ_OP_LU);
  assign sc_issue_hdl = sc_t_valid_s1 ? sc_t_hdl_s1 : (sc_t_valid_s2 ? sc_t_hdl_s2 : sc_lu_hdl_q);
  assign sc_issue_n128 = sc_t_valid_s1 ? sc_t_n128_s1 : sc_t_n128_s2;

  // Op stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_op_valid_q <= {OP_STAGES{1'b0}};
      sc_op_kind_q  <= {(OP_STAGES * 2) {1'b0}};
      sc_op_hdl_q   <= {(OP_STAGES * BZ_HDL_W) {1'b0}};
      sc_op_n128_q  <= {OP_STAGES{1'b0}};
    end else begin
      sc_op_valid_q <= {sc_op_valid_q[OP_STAGES-2:0], sc_issue};
      sc_op_kind_q  <= {sc_op_kind_q[(OP_STAGES-1)*2-1:0], sc_issue_kind};
      sc_op_hdl_q   <= {sc_op_hdl_q[(OP_STAGES-1)*BZ_HDL_W-1:0], sc_issue_hdl};
      sc_op_n128_q  <= {sc_op_n128_q[OP_STAGES-2:0], sc_issue_n128};
    end
  end

  assign sc_m0_valid = sc_op_valid_q[M0_STAGE-1];
  assign sc_m0_kind = sc_op_kind_q[(M0_STAGE-1)*2+:2];
  assign sc_m1_valid = sc_op_valid_q[M1_STAGE-1];
  assign sc_m1_kind = sc_op_kind_q[(M1_STAGE-1)*2+:2];
  assign sc_wr_valid = sc_op_valid_q[WR_STAGE-1];
  assign sc_wr_kind = sc_op_kind_q[(WR_STAGE-1)*2+:2];
  assign sc_wr_hdl = sc_op_hdl_q[(WR_STAGE-1)*BZ_HDL_W+:BZ_HDL_W];
  assign sc_wr_n128 = sc_op_n128_q[WR_STAGE-1];
  assign sc_lu_valid_s7 = sc_wr_valid && (sc_wr_kind == SEQ_OP_LU);
  assign sc_lu_valid_s8 = sc_op_valid_q[WR_STAGE] && (sc_op_kind_q[WR_STAGE*2+:2] == SEQ_OP_LU);
  assign sc_lu_wr = sc_op_valid_q[LU_WR_STAGE-1] &&
      (sc_op_kind_q[(LU_WR_STAGE-1)*2+:2] == SEQ_OP_LU);
  assign sc_lu_wr_hdl = sc_op_hdl_q[(LU_WR_STAGE-1)*BZ_HDL_W+:BZ_HDL_W];

  // The done pulses come with the last write, so a context reads ready from
  // the cycle its scalars are in the registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_lu_done     <= 1'b0;
      sc_lu_done_hdl <= {BZ_HDL_W{1'b0}};
      sc_gm_done     <= 1'b0;
      sc_gm_done_hdl <= {BZ_HDL_W{1'b0}};
    end else begin
      sc_lu_done <= sc_op_valid_q[LU_WR_STAGE-2] &&
          (sc_op_kind_q[(LU_WR_STAGE-2)*2+:2] == SEQ_OP_LU);
      sc_lu_done_hdl <= sc_op_hdl_q[(LU_WR_STAGE-2)*BZ_HDL_W+:BZ_HDL_W];
      sc_gm_done <= sc_m1_valid && (sc_m1_kind == SEQ_OP_B);
      sc_gm_done_hdl <= sc_op_hdl_q[(M1_STAGE-1)*BZ_HDL_W+:BZ_HDL_W];
    end
  end

  // Lanes
  genvar g;
  generate
    for (g = 0; g < BZ_NUSR; g = g + 1) begin : g_lane
      bz_seq_scal_lane u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .ln_t_valid     (sol_t_valid),
          .ln_t_ncode     (sc_t_ncode),
          .ln_t_sum       (sol_t_sum[g*BZ_TSUM_W+:BZ_TSUM_W]),
          .ln_t_q         (sc_q_q[(sc_t_hdl*BZ_NUSR+g)*BZ_FM_W+:BZ_FM_W]),
          .ln_t_mod       (sc_ctx_mod[(sc_t_hdl*BZ_NUSR+g)*2+:2]),
          .ln_t_valid_s1  (sc_t_valid_s1),
          .ln_rho_valid   (dm_rho_valid),
          .ln_rho         (dm_rho[g*BZ_RHO_W+:BZ_RHO_W]),
          .ln_rho_valid_s1(sc_rho_valid_s1),
          .ln_rho_valid_s2(sc_rho_valid_s2),
          .ln_rho_valid_s3(sc_rho_valid_s3),
          .ln_noise       (sc_noise_q),
          .ln_issue       (sc_issue),
          .ln_issue_kind  (sc_issue_kind),
          .ln_rcp_valid_s1(sc_op_valid_q[0]),
          .ln_m0_valid    (sc_m0_valid),
          .ln_m0_kind     (sc_m0_kind),
          .ln_m1_valid    (sc_m1_valid),
          .ln_m1_kind     (sc_m1_kind),
          .ln_n128        (sc_wr_n128),
          .ln_lu_valid_s7 (sc_lu_valid_s7),
          .ln_lu_valid_s8 (sc_lu_valid_s8),
          .ln_gm          (sc_ln_gm[g*BZ_GAMMA_W+:BZ_GAMMA_W]),
          .ln_q           (sc_ln_q[g*BZ_FM_W+:BZ_FM_W]),
          .ln_ig          (sc_ln_ig[g*BZ_F_W+:BZ_F_W]),
          .ln_b           (sc_ln_b[g*BZ_F_W+:BZ_F_W]),
          .ln_lu          (sc_ln_lu[g*BZ_LU_W+:BZ_LU_W])
      );
    end
  endgenerate

  // Context scalars
  always @(posedge clk) begin
    if (sc_alloc_valid) begin
      for (u = 0; u < BZ_NUSR; u = u + 1) begin
        sc_lu_q[(sc_alloc_hdl*BZ_NUSR+u)*BZ_LU_W+:BZ_LU_W] <= {8'd0, sc_alloc_noise};
        sc_rho_q[(sc_alloc_hdl*BZ_NUSR+u)*BZ_RHO_W+:BZ_RHO_W] <= {BZ_RHO_W{1'b0}};
        sc_q_q[(sc_alloc_hdl*BZ_NUSR+u)*BZ_FM_W+:BZ_FM_W] <= Q_ONE;
      end
    end
    if (dm_rho_valid) begin
      sc_rho_q[dm_rho_hdl*BZ_NUSR*BZ_RHO_W+:BZ_NUSR*BZ_RHO_W] <= dm_rho;
    end
    if (sc_rho_valid_s3) begin
      sc_q_q[sc_rho_hdl_s3*BZ_NUSR*BZ_FM_W+:BZ_NUSR*BZ_FM_W] <= sc_ln_q;
    end
    if (sc_t_valid_s1) begin
      sc_gm_q[sc_t_hdl_s1*BZ_NUSR*BZ_GAMMA_W+:BZ_NUSR*BZ_GAMMA_W] <= sc_ln_gm;
    end
    if (sc_wr_valid && sc_wr_kind == SEQ_OP_IG) begin
      sc_ig_q[sc_wr_hdl*BZ_NUSR*BZ_F_W+:BZ_NUSR*BZ_F_W] <= sc_ln_ig;
    end
    if (sc_wr_valid && sc_wr_kind == SEQ_OP_B) begin
      sc_b_q[sc_wr_hdl*BZ_NUSR*BZ_F_W+:BZ_NUSR*BZ_F_W] <= sc_ln_b;
    end
    if (sc_lu_wr) begin
      sc_lu_q[sc_lu_wr_hdl*BZ_NUSR*BZ_LU_W+:BZ_NUSR*BZ_LU_W] <= sc_ln_lu;
    end
  end

endmodule
