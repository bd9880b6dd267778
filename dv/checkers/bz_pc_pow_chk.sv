// Assertions on the power unit: tokens, the H plane and A buffer ports, pair
// ownership, the limit reads of the beta step and the status entries
module bz_pc_pow_chk (
    clk,
    rst_n,
    inv_tok_valid,
    pow_tok_ready,
    inv_tok,
    pow_h_req,
    pow_h_pair,
    pow_h_addr,
    ld_h_gnt,
    pow_a_req,
    pow_a_pair,
    pow_a_addr,
    inv_a_gnt,
    pow_beta_busy,
    pow_stat_valid,
    pow_stat,
    pow_beta_ready,
    pow_prep_done,
    ld_alloc,
    row_count,
    row_arrive,
    s_valid,
    l_valid,
    issue,
    cur_valid,
    cur_abort,
    acc_busy,
    limit_use,
    beta_sweep,
    beta_start,
    beta_idle,
    end_pending
);

  `include "bz_pc_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic inv_tok_valid;
  input logic pow_tok_ready;
  input logic [PC_TOK_W-1:0] inv_tok;
  input logic pow_h_req;
  input logic pow_h_pair;
  input logic [PC_HADDR_W-1:0] pow_h_addr;
  input logic ld_h_gnt;
  input logic pow_a_req;
  input logic pow_a_pair;
  input logic [PC_AADDR_W-1:0] pow_a_addr;
  input logic inv_a_gnt;
  input logic pow_beta_busy;
  input logic pow_stat_valid;
  input logic [PC_ST_W-1:0] pow_stat;
  input logic [PC_NPAIR-1:0] pow_beta_ready;
  input logic [PC_NPAIR-1:0] pow_prep_done;
  input logic [PC_NPAIR-1:0] ld_alloc;
  input logic [1:0] row_count;
  input logic row_arrive;
  input logic s_valid;
  input logic l_valid;
  input logic issue;
  input logic cur_valid;
  input logic cur_abort;
  input logic acc_busy;
  input logic limit_use;
  input logic beta_sweep;
  input logic beta_start;
  input logic beta_idle;
  input logic end_pending;

  // Pairs between ld_alloc and pow_prep_done
  logic [PC_NPAIR-1:0] owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q | ld_alloc) & ~pow_prep_done;
    end
  end

  // Handshakes
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_tok_valid && !pow_tok_ready |=> inv_tok_valid && $stable(inv_tok));
  a_h_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_h_req && !ld_h_gnt |=> pow_h_req && $stable({pow_h_pair, pow_h_addr}));
  a_a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_a_req && !inv_a_gnt |=> pow_a_req && $stable({pow_a_pair, pow_a_addr}));
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({pow_tok_ready, pow_h_req, pow_a_req, pow_beta_busy, pow_stat_valid,
                   pow_beta_ready, pow_prep_done}));
  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pow_h_req |-> !$isunknown({pow_h_pair, pow_h_addr})) and
      (pow_a_req |-> !$isunknown({pow_a_pair, pow_a_addr})));

  // Reads only of the pair being prepared
  a_h_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pow_h_req |-> owned_q[pow_h_pair]);
  a_a_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pow_a_req |-> owned_q[pow_a_pair]);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_alloc & owned_q) == '0);
  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (pow_prep_done & ~owned_q) == '0);

  // Row buffer: two rows at most, held or in flight
  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) row_count <= 2'd2);
  a_row_room :
  assert property (@(posedge clk) disable iff (!rst_n) row_arrive |-> !(s_valid && l_valid));
  a_row_lands :
  assert property (@(posedge clk) disable iff (!rst_n) row_arrive && l_valid |-> !s_valid);
  a_issue_current :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> cur_valid && !cur_abort && s_valid);

  // Limits are used only with pow_beta_busy high since the cycle before
  // their index was presented
  a_limit_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      limit_use |-> pow_beta_busy && $past(pow_beta_busy) && $past(pow_beta_busy, 2));
  a_sweep_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) beta_sweep |-> !acc_busy);
  a_beta_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) beta_start |-> beta_idle && end_pending);

  // Status entries and the end of preparation
  a_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_stat_valid && pow_stat[PC_ST_ERASED_BIT] |->
      pow_stat[PC_ST_ANT_LSB+:PC_ANT_IDX_W] == '0 && pow_stat[PC_ST_W-1:PC_ST_BM_LSB] == '0);
  a_done_with_stat :
  assert property (@(posedge clk) disable iff (!rst_n) pow_prep_done != '0 |-> pow_stat_valid);
  a_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pow_prep_done));
  a_ready_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pow_beta_ready & ~$past(pow_beta_ready)) != '0 |->
      pow_stat_valid && !pow_stat[PC_ST_ERASED_BIT] && pow_prep_done == (pow_beta_ready & ~$past(pow_beta_ready)));
endmodule

bind bz_pc_pow bz_pc_pow_chk u_bz_pc_pow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .inv_tok_valid(inv_tok_valid),
    .pow_tok_ready(pow_tok_ready),
    .inv_tok(inv_tok),
    .pow_h_req(pow_h_req),
    .pow_h_pair(pow_h_pair),
    .pow_h_addr(pow_h_addr),
    .ld_h_gnt(ld_h_gnt),
    .pow_a_req(pow_a_req),
    .pow_a_pair(pow_a_pair),
    .pow_a_addr(pow_a_addr),
    .inv_a_gnt(inv_a_gnt),
    .pow_beta_busy(pow_beta_busy),
    .pow_stat_valid(pow_stat_valid),
    .pow_stat(pow_stat),
    .pow_beta_ready(pow_beta_ready),
    .pow_prep_done(pow_prep_done),
    .ld_alloc(ld_alloc),
    .row_count(pow_row_count),
    .row_arrive(pow_row_arrive),
    .s_valid(pow_s_valid_q),
    .l_valid(pow_l_valid_q),
    .issue(pow_issue),
    .cur_valid(pow_c_valid_q),
    .cur_abort(pow_c_abort),
    .acc_busy(pow_acc_busy),
    .limit_use(u_beta.beta_dat_valid),
    .beta_sweep(u_beta.beta_sweep_q),
    .beta_start(pow_acc_last_done),
    .beta_idle(u_beta.beta_state_q == 3'd0),
    .end_pending(pow_end_q)
);
