// Assertions on the precoder inverse: C port and token handshakes, token
// order, words written before their tokens, the token queue, one access per
// A buffer per cycle and the pair ownership of the A buffer ports
module bz_pc_inv_chk (
    clk,
    rst_n,
    ld_c_valid,
    inv_c_ready,
    ld_c_word,
    ld_c_mask,
    ld_c_tok,
    inv_tok_valid,
    pow_tok_ready,
    inv_tok,
    pow_a_req,
    pow_a_pair,
    inv_a_gnt,
    sym_a_req,
    sym_a_pair,
    inv_clamp_count,
    pow_rd,
    pow_rd_pair,
    wr_valid,
    wr_pair,
    wr_addr,
    tokq_push,
    tokq_pop,
    tokq_level,
    eng_busy,
    eng_done
);

  `include "bz_pc_defs.vh"

  localparam integer NENG = 7;
  localparam integer TOKQ_DEPTH = 16;

  input logic clk;
  input logic rst_n;
  input logic ld_c_valid;
  input logic inv_c_ready;
  input logic [PC_CWORD_W-1:0] ld_c_word;
  input logic [PC_MASK_W-1:0] ld_c_mask;
  input logic [PC_TOK_W-1:0] ld_c_tok;
  input logic inv_tok_valid;
  input logic pow_tok_ready;
  input logic [PC_TOK_W-1:0] inv_tok;
  input logic pow_a_req;
  input logic pow_a_pair;
  input logic inv_a_gnt;
  input logic sym_a_req;
  input logic sym_a_pair;
  input logic [3:0] inv_clamp_count;
  input logic pow_rd;
  input logic pow_rd_pair;
  input logic wr_valid;
  input logic wr_pair;
  input logic [PC_AADDR_W-1:0] wr_addr;
  input logic tokq_push;
  input logic tokq_pop;
  input logic [4:0] tokq_level;
  input logic [NENG-1:0] eng_busy;
  input logic [NENG-1:0] eng_done;

  logic c_take;
  logic c_word;
  logic tok_xfer;
  logic [PC_TOK_W-1:0] tok_queue[$];
  logic written_q[PC_NPAIR][PC_NMAX];
  integer inflight_q[PC_NPAIR];

  assign c_take   = ld_c_valid && inv_c_ready;
  assign c_word   = c_take && !ld_c_tok[PC_TOK_ABORT_BIT];
  assign tok_xfer = inv_tok_valid && pow_tok_ready;

  // Tokens in flight, words of each pair in flight, and words written since
  // their C word was taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_queue.delete();
      inflight_q[0] <= 0;
      inflight_q[1] <= 0;
      for (int p = 0; p < PC_NPAIR; p++) begin
        for (int k = 0; k < PC_NMAX; k++) begin
          written_q[p][k] <= 1'b0;
        end
      end
    end else begin
      if (tok_xfer) begin
        void'(tok_queue.pop_front());
      end
      if (c_take) begin
        tok_queue.push_back(ld_c_tok);
      end
      for (int p = 0; p < PC_NPAIR; p++) begin
        inflight_q[p] <= inflight_q[p] + ((c_word && ld_c_tok[PC_TOK_PAIR_BIT] == p) ? 1 : 0) -
            ((tok_xfer && !inv_tok[PC_TOK_ABORT_BIT] && inv_tok[PC_TOK_PAIR_BIT] == p) ? 1 : 0);
      end
      if (wr_valid) begin
        written_q[wr_pair][wr_addr] <= 1'b1;
      end
      if (c_word) begin
        written_q[ld_c_tok[PC_TOK_PAIR_BIT]][ld_c_tok[PC_TOK_K_LSB+:PC_AADDR_W]] <= 1'b0;
      end
    end
  end

  // C port
  a_c_ready_reset :
  assert property (@(posedge clk) !rst_n |-> inv_c_ready !== 1'b1);

  a_c_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ld_c_valid && !inv_c_ready |=> ld_c_valid && $stable(ld_c_tok));

  a_c_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !inv_c_ready && !ld_c_tok[PC_TOK_ABORT_BIT] |=> $stable(
      {ld_c_word, ld_c_mask}
  ));

  a_c_known :
  assert property (@(posedge clk) disable iff (!rst_n) c_word |-> !$isunknown({ld_c_word, ld_c_mask, ld_c_tok}));

  // Tokens: held until taken, in arrival order, a word's token only once the
  // word is written
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n) inv_tok_valid && !pow_tok_ready |=> inv_tok_valid && $stable(
      inv_tok
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {inv_c_ready, inv_tok_valid, inv_a_gnt, inv_clamp_count}
  ));

  a_tok_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_tok_valid |-> tok_queue.size() != 0 && inv_tok == tok_queue[0]);

  a_tok_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_tok_valid && !inv_tok[PC_TOK_ABORT_BIT] |->
      written_q[inv_tok[PC_TOK_PAIR_BIT]][inv_tok[PC_TOK_K_LSB+:PC_AADDR_W]]);

  // Token queue
  a_tokq_push :
  assert property (@(posedge clk) disable iff (!rst_n) tokq_push |-> tokq_level < TOKQ_DEPTH || tokq_pop);

  a_tokq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tokq_pop |-> tokq_level != 0);

  // Engines finish only while they hold a subcarrier
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_done & ~eng_busy) == '0);

  // A buffers: one access per buffer per cycle, writes only for words in
  // flight, and the symbols unit never reads a pair the inverse still fills
  a_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) inv_a_gnt |-> pow_a_req);

  a_gnt_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) pow_rd |=> inv_a_gnt);

  a_gnt_read :
  assert property (@(posedge clk) disable iff (!rst_n) inv_a_gnt |-> $past(pow_rd));

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((wr_valid && wr_pair == 1'b0) + (sym_a_req && sym_a_pair == 1'b0) +
       (pow_rd && pow_rd_pair == 1'b0)) <= 1 &&
      ((wr_valid && wr_pair == 1'b1) + (sym_a_req && sym_a_pair == 1'b1) +
       (pow_rd && pow_rd_pair == 1'b1)) <= 1);

  a_write_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> inflight_q[wr_pair] > 0);

  a_sym_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sym_a_req |-> inflight_q[sym_a_pair] == 0);

endmodule

bind bz_pc_inv bz_pc_inv_chk u_bz_pc_inv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ld_c_valid(ld_c_valid),
    .inv_c_ready(inv_c_ready),
    .ld_c_word(ld_c_word),
    .ld_c_mask(ld_c_mask),
    .ld_c_tok(ld_c_tok),
    .inv_tok_valid(inv_tok_valid),
    .pow_tok_ready(pow_tok_ready),
    .inv_tok(inv_tok),
    .pow_a_req(pow_a_req),
    .pow_a_pair(pow_a_pair),
    .inv_a_gnt(inv_a_gnt),
    .sym_a_req(sym_a_req),
    .sym_a_pair(sym_a_pair),
    .inv_clamp_count(inv_clamp_count),
    .pow_rd(pow_rd),
    .pow_rd_pair(pow_pend_pair_q),
    .wr_valid(wr_valid_q),
    .wr_pair(wr_pair_q),
    .wr_addr(wr_addr_q),
    .tokq_push(c_take),
    .tokq_pop(tok_pop),
    .tokq_level(tokq_level),
    .eng_busy(eng_busy_q),
    .eng_done(eng_done)
);
