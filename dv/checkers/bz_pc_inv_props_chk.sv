// Simulation copies of the inverse proofs: token hand-over, A buffer ports and
// the closing token of each slot
module bz_pc_inv_props_chk (
    input logic clk,
    input logic rst_n,
    input logic ld_c_valid,
    input logic inv_c_ready,
    input logic [17:0] ld_c_tok,
    input logic inv_tok_valid,
    input logic pow_tok_ready,
    input logic [17:0] inv_tok,
    input logic pow_a_req,
    input logic pow_a_pair,
    input logic [7:0] pow_a_addr,
    input logic inv_a_gnt,
    input logic [1:0] abuf_pow_rd,
    input logic [15:0] ram_addr,
    input logic sym_a_req,
    input logic sym_a_pair,
    input logic wr_valid_q,
    input logic wr_pair_q
);

  `include "bz_pc_defs.vh"

  wire c_take = ld_c_valid && inv_c_ready;
  wire c_pair = ld_c_tok[PC_TOK_PAIR_BIT];
  wire c_skip = ld_c_tok[PC_TOK_ABORT_BIT] && ld_c_tok[PC_TOK_FIRST_BIT];
  wire c_close = ld_c_tok[PC_TOK_LAST_BIT] ||
      (ld_c_tok[PC_TOK_ABORT_BIT] && !ld_c_tok[PC_TOK_FIRST_BIT]);
  wire t_pop = inv_tok_valid && pow_tok_ready;
  wire t_pair = inv_tok[PC_TOK_PAIR_BIT];
  wire t_skip = inv_tok[PC_TOK_ABORT_BIT] && inv_tok[PC_TOK_FIRST_BIT];
  wire t_close = inv_tok[PC_TOK_LAST_BIT] ||
      (inv_tok[PC_TOK_ABORT_BIT] && !inv_tok[PC_TOK_FIRST_BIT]);

  // Tokens of each pair inside the inverse, and whether the slot's closing
  // token is among them
  logic [4:0] work[2];
  logic [1:0] closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing <= '0;
      for (int p = 0; p < 2; p++) work[p] <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        work[p] <= work[p] + 5'(c_take && !c_skip && c_pair == p) -
            5'(t_pop && !t_skip && t_pair == p);
        if (c_take && !c_skip && c_close && c_pair == p) begin
          closing[p] <= 1'b1;
        end else if (t_pop && !t_skip && t_close && t_pair == p) begin
          closing[p] <= 1'b0;
        end
      end
    end
  end

  // Hand-over: offers held until taken
  a_c_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !inv_c_ready |=> ld_c_valid && $stable(ld_c_tok));

  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_tok_valid && !pow_tok_ready |=> inv_tok_valid && $stable(inv_tok));

  a_tok_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({inv_c_ready, inv_tok_valid, inv_a_gnt}) &&
      (!inv_tok_valid || !$isunknown(inv_tok)));

  // Neighbour rules the proof assumes: no token of a pair after its slot's
  // closing token until that token has left, symbol reads of a pair with
  // nothing in the inverse, and a power read request held until its grant
  a_a_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !c_skip |-> !closing[c_pair]);

  a_a_sym_rule :
  assert property (@(posedge clk) disable iff (!rst_n) sym_a_req |-> work[sym_a_pair] == '0);

  a_a_pow_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_a_req && !inv_a_gnt |=> pow_a_req && $stable({pow_a_pair, pow_a_addr}));

  // The grant comes in the cycle after the power read, the request still held
  a_a_gnt_read :
  assert property (@(posedge clk) disable iff (!rst_n) inv_a_gnt == $past(abuf_pow_rd != '0));

  a_a_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) inv_a_gnt |-> pow_a_req);

  for (genvar gp = 0; gp < 2; gp++) begin : g_abuf
    // One access per A buffer and cycle, a write only for a subcarrier held
    a_a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0({wr_valid_q && wr_pair_q == gp, sym_a_req && sym_a_pair == gp,
                  abuf_pow_rd[gp]}));

    // A power read serves the request held, at its pair and subcarrier
    a_a_pow_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        abuf_pow_rd[gp] |-> pow_a_req && pow_a_pair == gp && ram_addr[8*gp+:8] == pow_a_addr);

    a_a_wr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid_q && wr_pair_q == gp |-> work[gp] != '0);

    // The closing token leaves with nothing else of its pair behind it
    a_a_close_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        t_pop && !t_skip && t_close && t_pair == gp |-> work[gp] == 5'd1);
  end

endmodule

bind bz_pc_inv bz_pc_inv_props_chk u_bz_pc_inv_props_chk (
    .*,
    .abuf_pow_rd({g_abuf[1].pow_here, g_abuf[0].pow_here})
);
