// Scalar unit: job spacing, the reciprocal issue and the turnarounds
module bz_seq_scal_chk (
    input logic clk,
    input logic rst_n,
    input logic sol_t_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the handle of the pass tag is checked here
    input logic [6:0] sol_t_pt,
    // verilator lint_on UNUSEDSIGNAL
    input logic dm_rho_valid,
    input logic [1:0] dm_rho_hdl,
    input logic sc_t_valid_s1,
    input logic sc_t_valid_s2,
    input logic sc_rho_valid_s1,
    input logic sc_rho_valid_s2,
    input logic sc_rho_valid_s3,
    input logic sc_lu_pend_q,
    input logic sc_lu_go,
    input logic sc_gm_done,
    input logic [1:0] sc_gm_done_hdl,
    input logic sc_lu_done,
    input logic [1:0] sc_lu_done_hdl
);
  // Cycles from the solver's sums to the cycle the context reads ready, and
  // from rho to the first cycle the next pass may issue
  localparam int GM_TURN = 10;
  localparam int LU_TURN_MAX = 16;
  localparam int LU_WAIT_MAX = 2;

  longint cycle;
  longint chk_t_cycle;
  longint chk_rho_cycle;
  logic [1:0] chk_t_hdl;
  logic [1:0] chk_rho_hdl;
  logic chk_t_open;
  logic chk_rho_open;
  int chk_lu_wait;
  int gm_count;
  int gm_min;
  int gm_max;
  int lu_count;
  int lu_min;
  int lu_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      chk_t_open <= 1'b0;
      chk_rho_open <= 1'b0;
      chk_lu_wait <= 0;
      gm_count <= 0;
      gm_min <= 0;
      gm_max <= 0;
      lu_count <= 0;
      lu_min <= 0;
      lu_max <= 0;
    end else begin
      cycle <= cycle + 1;
      chk_lu_wait <= (sc_lu_pend_q && !sc_lu_go) ? chk_lu_wait + 1 : 0;
      if (sc_gm_done) begin
        chk_t_open <= 1'b0;
        gm_count <= gm_count + 1;
        gm_min <= (gm_count == 0 || int'(cycle - chk_t_cycle + 1) < gm_min) ?
            int'(cycle - chk_t_cycle + 1) : gm_min;
        gm_max <= (int'(cycle - chk_t_cycle + 1) > gm_max) ? int'(cycle - chk_t_cycle + 1) : gm_max;
      end
      if (sol_t_valid) begin
        chk_t_open  <= 1'b1;
        chk_t_cycle <= cycle;
        chk_t_hdl   <= sol_t_pt[1:0];
      end
      if (sc_lu_done) begin
        chk_rho_open <= 1'b0;
        lu_count <= lu_count + 1;
        lu_min <= (lu_count == 0 || int'(cycle - chk_rho_cycle + 1) < lu_min) ?
            int'(cycle - chk_rho_cycle + 1) : lu_min;
        lu_max <= (int'(cycle - chk_rho_cycle + 1) > lu_max) ?
            int'(cycle - chk_rho_cycle + 1) : lu_max;
      end
      if (dm_rho_valid) begin
        chk_rho_open  <= 1'b1;
        chk_rho_cycle <= cycle;
        chk_rho_hdl   <= dm_rho_hdl;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Jobs of a kind are far apart, so the lanes hold a job's operands between
  // its stages
  a_t_spacing :
  assert property (sol_t_valid |=> !sol_t_valid [* GM_TURN - 1])
  else $error("solver sums closer than %0d cycles", GM_TURN);
  a_rho_spacing :
  assert property (dm_rho_valid |-> !sc_rho_valid_s1 && !sc_rho_valid_s2 && !sc_rho_valid_s3 &&
                   !sc_lu_pend_q)
  else $error("rho of handle %0d while an earlier loading waits", dm_rho_hdl);

  // One reciprocal operation per cycle, and a waiting Lu is not starved
  a_issue_one :
  assert property (!(sc_t_valid_s1 && sc_t_valid_s2) && !(sc_lu_go && (sc_t_valid_s1 || sc_t_valid_s2)))
  else $error("two reciprocal operations in one cycle");
  a_lu_wait :
  assert property (chk_lu_wait <= LU_WAIT_MAX)
  else $error("loading waited %0d cycles for the reciprocals", chk_lu_wait);

  // Fixed turnaround of IG and B, and Lu within its bound, each for its own handle
  a_gm_turn :
  assert property (sol_t_valid |-> ##(GM_TURN-1) sc_gm_done && sc_gm_done_hdl == $past(
      sol_t_pt[1:0], GM_TURN - 1
  ))
  else $error("IG and B not ready %0d cycles after the solver's sums", GM_TURN);
  a_gm_done_cause :
  assert property (sc_gm_done |-> chk_t_open && sc_gm_done_hdl == chk_t_hdl)
  else $error("scalars done for handle %0d without its sums", sc_gm_done_hdl);
  a_lu_done_cause :
  assert property (sc_lu_done |-> chk_rho_open && sc_lu_done_hdl == chk_rho_hdl &&
                   int'(cycle - chk_rho_cycle + 1) <= LU_TURN_MAX)
  else $error("loading of handle %0d done late or without its rho", sc_lu_done_hdl);
  a_lu_done_seen :
  assert property (chk_rho_open |-> int'(cycle - chk_rho_cycle + 1) <= LU_TURN_MAX)
  else $error("loading of handle %0d not done within %0d cycles", chk_rho_hdl, LU_TURN_MAX);

  final begin
    if (gm_count > 0) begin
      $display("[scal] IG and B of %0d passes ready %0d to %0d cycles after the solver's sums",
               gm_count, gm_min, gm_max);
    end
    if (lu_count > 0) begin
      $display("[scal] Lu of %0d passes ready %0d to %0d cycles after rho", lu_count, lu_min,
               lu_max);
    end
  end

endmodule

// One lane: operands and products stay normalized
module bz_seq_scal_lane_chk (
    input logic clk,
    input logic rst_n,
    input logic ln_t_valid_s1,
    input logic [16:0] ln_gc_s1,
    input logic ln_issue,
    input logic [16:0] ln_rcp_m_s0,
    input logic ln_rcp_valid,
    input logic ln_m1_valid,
    input logic [1:0] ln_m1_kind,
    input logic [33:0] ln_p1_s7
);
  localparam logic [1:0] OP_LU = 2'd0;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Gc = max(1, 2^17 - Gm) is inverted later, so it is never zero
  a_gc_nonzero :
  assert property (ln_t_valid_s1 |-> ln_gc_s1 != '0)
  else $error("seq: Gc of the scalar lane is zero");
  a_rcp_norm :
  assert property (ln_issue |=> ln_rcp_m_s0[16])
  else $error("seq: reciprocal operand %0d not normalized", ln_rcp_m_s0);
  a_rcp_align :
  assert property (ln_rcp_valid == ln_m1_valid)
  else $error("seq: reciprocal result and product stage out of step");
  a_p1_norm :
  assert property (ln_m1_valid && ln_m1_kind != OP_LU |=> ln_p1_s7[33:32] != 2'b00)
  else $error("seq: product of two normalized mantissas below 2^32");

endmodule

bind bz_seq_scal bz_seq_scal_chk u_bz_seq_scal_chk (.*);
bind bz_seq_scal_lane bz_seq_scal_lane_chk u_bz_seq_scal_lane_chk (.*);
