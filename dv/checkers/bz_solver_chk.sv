// Solver protocol checker: input rate and pass framing, fixed latency,
// tag passthrough, sums and events tied to their subcarrier
module bz_solver_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_sol_valid,
    input logic [7:0] seq_sol_mask,
    input logic [6:0] seq_sol_pt,
    input logic seq_sol_first,
    input logic seq_sol_last,
    input logic sol_e_valid,
    input logic [287:0] sol_e_data,
    input logic [6:0] sol_e_pt,
    input logic sol_e_first,
    input logic sol_e_last,
    input logic sol_t_valid,
    input logic [6:0] sol_t_pt,
    input logic [207:0] sol_t_sum,
    input logic [7:0] sol_ev_pivot
);
  `include "bz_defs.vh"
  `include "bz_solver.vh"

  localparam integer MAX_LAT = 160;

  logic in_pass_q;
  logic [BZ_PT_W-1:0] pass_pt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_q <= 1'b0;
      pass_pt_q <= '0;
    end else if (seq_sol_valid) begin
      in_pass_q <= !seq_sol_last;
      if (seq_sol_first) pass_pt_q <= seq_sol_pt;
    end
  end

  // Inputs
  a_input_rate :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sol_valid |=> !seq_sol_valid [* 3])
  else $error("solver: subcarriers closer than 4 cycles");

  a_pass_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sol_valid && seq_sol_first |-> !in_pass_q)
  else $error("solver: a pass starts inside another pass");

  a_pass_body :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sol_valid && !seq_sol_first |-> in_pass_q)
  else $error("solver: a subcarrier outside a pass");

  a_pass_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sol_valid && !seq_sol_first |-> seq_sol_pt == pass_pt_q)
  else $error("solver: the pass tag changes inside a pass");

  // Fixed latency, no loss and no spurious output
  a_latency_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sol_valid |-> ##BZ_SOL_LAT sol_e_valid)
  else $error("solver: a subcarrier did not come out after %0d cycles", BZ_SOL_LAT);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) sol_e_valid |-> $past(
      seq_sol_valid, BZ_SOL_LAT
  ))
  else $error("solver: output without an input");

  a_latency_budget :
  assert property (@(posedge clk) BZ_SOL_LAT <= MAX_LAT)
  else $error("solver: latency %0d above the budget", BZ_SOL_LAT);

  a_side_band :
  assert property (@(posedge clk) disable iff (!rst_n) sol_e_valid |-> sol_e_pt == $past(
      seq_sol_pt, BZ_SOL_LAT
  ) && sol_e_first == $past(
      seq_sol_first, BZ_SOL_LAT
  ) && sol_e_last == $past(
      seq_sol_last, BZ_SOL_LAT
  ))
  else $error("solver: tag, first or last does not match its input");

  a_inactive_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sol_e_valid |-> (sol_e_data & ~{{36{$past(
      seq_sol_mask[7], BZ_SOL_LAT
  )}}, {36{$past(
      seq_sol_mask[6], BZ_SOL_LAT
  )}}, {36{$past(
      seq_sol_mask[5], BZ_SOL_LAT
  )}}, {36{$past(
      seq_sol_mask[4], BZ_SOL_LAT
  )}}, {36{$past(
      seq_sol_mask[3], BZ_SOL_LAT
  )}}, {36{$past(
      seq_sol_mask[2], BZ_SOL_LAT
  )}}, {36{$past(
      seq_sol_mask[1], BZ_SOL_LAT
  )}}, {36{$past(
      seq_sol_mask[0], BZ_SOL_LAT
  )}}}) == '0)
  else $error("solver: nonzero correction of an inactive user");

  a_flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sol_e_first || sol_e_last |-> sol_e_valid)
  else $error("solver: first or last flag without a correction");

  // Sums and events
  a_sum_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) sol_t_valid == (sol_e_valid && sol_e_last))
  else $error("solver: sum not aligned with the last correction");

  a_sum_tag :
  assert property (@(posedge clk) disable iff (!rst_n) sol_t_valid |-> sol_t_pt == sol_e_pt)
  else $error("solver: sum tag differs from its pass");

  a_pivot_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) sol_ev_pivot != '0 |-> sol_e_valid)
  else $error("solver: pivot event without a subcarrier");

  a_pivot_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      sol_ev_pivot != '0 |-> (sol_ev_pivot & ~$past(
      seq_sol_mask, BZ_SOL_LAT
  )) == '0 && !sol_e_pt[BZ_PT_ERASE_BIT])
  else $error("solver: pivot event of an inactive user or an erased block");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sol_e_valid, sol_t_valid, sol_ev_pivot}
  ) && (sol_e_valid -> !$isunknown(
      {sol_e_data, sol_e_pt, sol_e_first, sol_e_last}
  )) && (sol_t_valid -> !$isunknown(
      {sol_t_sum, sol_t_pt}
  )))
  else $error("solver: unknown value on a valid output");

endmodule

bind bz_solver bz_solver_chk u_bz_solver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_sol_valid(seq_sol_valid),
    .seq_sol_mask(seq_sol_mask),
    .seq_sol_pt(seq_sol_pt),
    .seq_sol_first(seq_sol_first),
    .seq_sol_last(seq_sol_last),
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

// Sharing invariants inside the solver: the delay slots and the phase
// selects of the shared multipliers rely on four cycles between subcarriers
module bz_sol_hold_chk (
    input logic clk,
    input logic rst_n,
    input logic hold_in_valid
);

  a_hold_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) hold_in_valid |=> !hold_in_valid [* 3])
  else $error("solver: a delay slot is overwritten before it is read");

endmodule

module bz_sol_phase_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase_live
);

  a_one_phase :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(phase_live))
  else $error("solver: two phases of a shared multiplier live at once");

endmodule

bind bz_sol_hold bz_sol_hold_chk u_bz_sol_hold_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hold_in_valid(hold_in_valid)
);

bind bz_sol_upd bz_sol_phase_chk u_bz_sol_upd_phase_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase_live(upd_vld[13:10])
);

bind bz_sol_col bz_sol_phase_chk u_bz_sol_msq_phase_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase_live(col_vld[4:1])
);

bind bz_sol_col bz_sol_phase_chk u_bz_sol_t_phase_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase_live(col_vld[14:11])
);
