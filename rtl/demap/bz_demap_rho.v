// Reliability of a non-final pass. Every user accumulates Re(xm) Re(xh) +
// Im(xm) Im(xh) over its N symbols. The pass's last sample copies the sums
// aside and one shared multiplier turns them into rho, one user per cycle, so
// the next pass can start accumulating at once.
module bz_demap_rho (
    clk,
    rst_n,
    rho_in_valid,
    rho_in_c,
    rho_in_first,
    rho_in_last,
    rho_in_term0,
    rho_in_term1,
    rho_in_hdl,
    rho_in_ncode,
    rho_in_mod,
    rho_in_mask,
    dm_rho_valid,
    dm_rho_hdl,
    dm_rho
);
  `include "bz_defs.vh"
  `include "bz_demap.vh"

  localparam integer HALF_W = BZ_RHOACC_W / 2;
  localparam integer HI_PROD_W = HALF_W + BZ_FM_W + 1;
  localparam integer LO_PROD_W = HALF_W + BZ_FM_W;
  localparam integer SUM_W = BZ_RHOACC_W + BZ_FM_W + 1;
  localparam [BZ_RHO_W-1:0] RHO_MAX = BZ_RHO_MAX[BZ_RHO_W-1:0];
  localparam integer LAST_USER_I = BZ_NUSR - 1;
  localparam [2:0] LAST_USER = LAST_USER_I[2:0];

  input wire clk;
  input wire rst_n;
  input wire rho_in_valid;
  input wire [1:0] rho_in_c;
  input wire rho_in_first;
  input wire rho_in_last;
  input wire [DM_TERM_W-1:0] rho_in_term0;
  input wire [DM_TERM_W-1:0] rho_in_term1;
  input wire [BZ_HDL_W-1:0] rho_in_hdl;
  input wire [1:0] rho_in_ncode;
  input wire [2*BZ_NUSR-1:0] rho_in_mod;
  input wire [BZ_NUSR-1:0] rho_in_mask;
  output reg dm_rho_valid;
  output reg [BZ_HDL_W-1:0] dm_rho_hdl;
  output wire [BZ_NUSR*BZ_RHO_W-1:0] dm_rho;

  // Accumulators and the copy taken at the pass end
  reg [BZ_RHOACC_W-1:0] rho_acc_q[0:BZ_NUSR-1];
  reg [BZ_RHOACC_W-1:0] rho_snap_q[0:BZ_NUSR-1];
  reg [2*BZ_NUSR-1:0] rho_mod_q;
  reg [BZ_NUSR-1:0] rho_mask_q;
  reg [1:0] rho_ncode_q;
  wire [BZ_RHOACC_W-1:0] rho_sum0;
  wire [BZ_RHOACC_W-1:0] rho_sum1;
  wire [2:0] rho_user0 = {rho_in_c, 1'b0};
  wire [2:0] rho_user1 = {rho_in_c, 1'b1};

  // Serial conversion
  reg rho_busy_q;
  reg [2:0] rho_user_q;
  reg [BZ_FM_W-1:0] rho_k;
  wire [BZ_RHOACC_W-1:0] rho_sel = rho_snap_q[rho_user_q];
  reg rho_p_valid_q;
  reg [2:0] rho_p_user_q;
  reg signed [HI_PROD_W-1:0] rho_p_hi_q;
  reg [LO_PROD_W-1:0] rho_p_lo_q;
  reg rho_s_valid_q;
  reg [2:0] rho_s_user_q;
  reg signed [SUM_W-1:0] rho_s_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bits up to the 0.99 clamp matter
  reg signed [SUM_W-1:0] rho_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BZ_RHO_W-1:0] rho_q[0:BZ_NUSR-1];

  integer u;

  // Accumulate
  assign rho_sum0 = (rho_in_first ? {BZ_RHOACC_W{1'b0}} : rho_acc_q[rho_user0]) +
      {{(BZ_RHOACC_W - DM_TERM_W) {rho_in_term0[DM_TERM_W-1]}}, rho_in_term0};
  assign rho_sum1 = (rho_in_first ? {BZ_RHOACC_W{1'b0}} : rho_acc_q[rho_user1]) +
      {{(BZ_RHOACC_W - DM_TERM_W) {rho_in_term1[DM_TERM_W-1]}}, rho_in_term1};

  always @(posedge clk) begin
    if (rho_in_valid) begin
      rho_acc_q[rho_user0] <= rho_sum0;
      rho_acc_q[rho_user1] <= rho_sum1;
    end
    if (rho_in_valid && rho_in_last) begin
      for (u = 0; u < BZ_NUSR; u = u + 1) begin
        if (u[2:0] == rho_user0) begin
          rho_snap_q[u] <= rho_sum0;
        end else if (u[2:0] == rho_user1) begin
          rho_snap_q[u] <= rho_sum1;
        end else begin
          rho_snap_q[u] <= rho_acc_q[u];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rho_busy_q  <= 1'b0;
      rho_user_q  <= 3'd0;
      dm_rho_hdl  <= {BZ_HDL_W{1'b0}};
      rho_mod_q   <= {(2 * BZ_NUSR) {1'b0}};
      rho_mask_q  <= {BZ_NUSR{1'b0}};
      rho_ncode_q <= 2'd0;
    end else if (rho_in_valid && rho_in_last) begin
      rho_busy_q  <= 1'b1;
      rho_user_q  <= 3'd0;
      dm_rho_hdl  <= rho_in_hdl;
      rho_mod_q   <= rho_in_mod;
      rho_mask_q  <= rho_in_mask;
      rho_ncode_q <= rho_in_ncode;
    end else if (rho_busy_q) begin
      rho_user_q <= rho_user_q + 1'b1;
      if (rho_user_q == LAST_USER) begin
        rho_busy_q <= 1'b0;
      end
    end
  end

  // Products with RHOK, split into 16-bit halves of the sum
  always @(*) begin
    case (rho_mod_q[2*rho_user_q+:2])
      BZ_MOD_QPSK: rho_k = DM_RHOK_QPSK;
      BZ_MOD_16Q:  rho_k = DM_RHOK_16Q;
      BZ_MOD_64Q:  rho_k = DM_RHOK_64Q;
      default:     rho_k = DM_RHOK_256Q;
    endcase
  end

  always @(posedge clk) begin
    rho_p_hi_q <= $signed(rho_sel[BZ_RHOACC_W-1:HALF_W]) * $signed({1'b0, rho_k});
    rho_p_lo_q <= rho_sel[HALF_W-1:0] * rho_k;
    rho_s_q <= {rho_p_hi_q, {HALF_W{1'b0}}} + $signed({{(SUM_W - LO_PROD_W) {1'b0}}, rho_p_lo_q});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rho_p_valid_q <= 1'b0;
      rho_p_user_q  <= 3'd0;
      rho_s_valid_q <= 1'b0;
      rho_s_user_q  <= 3'd0;
      dm_rho_valid  <= 1'b0;
    end else begin
      rho_p_valid_q <= rho_busy_q;
      rho_p_user_q  <= rho_user_q;
      rho_s_valid_q <= rho_p_valid_q;
      rho_s_user_q  <= rho_p_user_q;
      dm_rho_valid  <= rho_s_valid_q && (rho_s_user_q == LAST_USER);
    end
  end

  // rho = min(0.99, max(0, fl(racc * RHOK, 13 + n)))
  always @(*) begin
    case (rho_ncode_q)
      BZ_N64:  rho_shifted = rho_s_q >>> 19;
      BZ_N128: rho_shifted = rho_s_q >>> 20;
      default: rho_shifted = rho_s_q >>> 21;
    endcase
  end

  always @(posedge clk) begin
    if (rho_s_valid_q) begin
      if (rho_shifted[SUM_W-1] || !rho_mask_q[rho_s_user_q]) begin
        rho_q[rho_s_user_q] <= {BZ_RHO_W{1'b0}};
      end else if (rho_shifted > $signed({{(SUM_W - BZ_RHO_W) {1'b0}}, RHO_MAX})) begin
        rho_q[rho_s_user_q] <= RHO_MAX;
      end else begin
        rho_q[rho_s_user_q] <= rho_shifted[BZ_RHO_W-1:0];
      end
    end
  end

  genvar gu;
  generate
    for (gu = 0; gu < BZ_NUSR; gu = gu + 1) begin : g_rho
      assign dm_rho[gu*BZ_RHO_W+:BZ_RHO_W] = rho_q[gu];
    end
  endgenerate

endmodule
