// Assertions on an inverse engine: starts only when idle, pivots spaced for
// the held reciprocal index, one write per slot per cycle, and the diagonals
// of the inverse non-negative before their exponent is taken
module bz_pc_inv_eng_chk (
    clk,
    rst_n,
    eng_start,
    eng_run,
    eng_done,
    iss_valid,
    piv_valid,
    wr_en,
    wr_dest,
    rcp_valid,
    rcp_slot,
    xd_valid,
    xd_value
);

  // The reciprocal's index is held from the pivot's floor stage until the
  // result, seven cycles later
  localparam integer PIVOT_GAP = 7;

  input logic clk;
  input logic rst_n;
  input logic eng_start;
  input logic eng_run;
  input logic eng_done;
  input logic iss_valid;
  input logic piv_valid;
  input logic wr_en;
  input logic [6:0] wr_dest;
  input logic rcp_valid;
  input logic [6:0] rcp_slot;
  input logic xd_valid;
  input logic [39:0] xd_value;

  integer since_pivot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pivot_q <= PIVOT_GAP;
    end else begin
      since_pivot_q <= piv_valid ? 1 : (since_pivot_q < PIVOT_GAP ? since_pivot_q + 1 : since_pivot_q);
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> !eng_run);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done |=> !eng_done);

  a_issue_running :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> $past(eng_run));

  a_pivot_gap :
  assert property (@(posedge clk) disable iff (!rst_n) piv_valid |-> since_pivot_q >= PIVOT_GAP);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && rcp_valid |-> wr_dest != rcp_slot);

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_dest < 7'd100);

  a_diag_sign :
  assert property (@(posedge clk) disable iff (!rst_n) xd_valid |-> !xd_value[39]);

endmodule

bind bz_pc_inv_eng bz_pc_inv_eng_chk u_bz_pc_inv_eng_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eng_start(eng_start),
    .eng_run(eng_run_q),
    .eng_done(eng_done),
    .iss_valid(iss_valid),
    .piv_valid(piv_valid_s7),
    .wr_en(wr_en),
    .wr_dest(s6_dest),
    .rcp_valid(rcp_out_valid),
    .rcp_slot(rcp_slot),
    .xd_valid(s4_last && (s4_post == 3'd5)),
    .xd_value(acc_re_q)
);
