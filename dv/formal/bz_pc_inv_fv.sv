// Formal harness of the precoder inverse: the one port of each A buffer, A
// words written only for subcarriers the inverse holds, and a slot's closing
// token leaving with nothing else of its pair behind it
module bz_pc_inv_fv (
    input logic clk,
    input logic rst_n,
    input logic ld_c_valid,
    input logic [1147:0] ld_c_word,
    input logic [7:0] ld_c_mask,
    input logic [17:0] ld_c_tok,
    input logic pow_tok_ready,
    input logic pow_a_req,
    input logic pow_a_pair,
    input logic [7:0] pow_a_addr,
    input logic sym_a_req,
    input logic sym_a_pair,
    input logic [7:0] sym_a_addr
);

  `include "bz_pc_defs.vh"

  logic inv_c_ready;
  logic inv_tok_valid;
  logic [PC_TOK_W-1:0] inv_tok;
  logic inv_a_gnt;
  logic [PC_AWORD_W-1:0] inv_a_pow_rdata;
  logic [PC_AWORD_W-1:0] inv_a_sym_rdata;
  logic [3:0] inv_clamp_count;

  bz_pc_inv dut (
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
      .pow_a_addr(pow_a_addr),
      .inv_a_gnt(inv_a_gnt),
      .inv_a_pow_rdata(inv_a_pow_rdata),
      .sym_a_req(sym_a_req),
      .sym_a_pair(sym_a_pair),
      .sym_a_addr(sym_a_addr),
      .inv_a_sym_rdata(inv_a_sym_rdata),
      .inv_clamp_count(inv_clamp_count)
  );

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

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Tokens of each pair inside the inverse, and whether the closing token of
  // the pair's slot is among them
  logic [4:0] work[PC_NPAIR];
  logic [PC_NPAIR-1:0] closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing <= '0;
      for (int p = 0; p < PC_NPAIR; p++) work[p] <= '0;
    end else begin
      for (int p = 0; p < PC_NPAIR; p++) begin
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

  // Loader rules: an offer is held until taken, and once a slot's closing
  // token is taken no token of its pair follows until that token has left
  // for the power unit, because the pair is allocated again only after the
  // power unit has ended the slot. The symbols unit reads a pair in use,
  // which has no subcarrier in the inverse.
  logic offer_q;
  logic [PC_TOK_W-1:0] offer_tok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= ld_c_valid && !inv_c_ready;
    end
  end

  always_ff @(posedge clk) offer_tok_q <= ld_c_tok;

  always_comb begin
    if (rst_n) begin
      if (offer_q) begin
        assume (ld_c_valid && ld_c_tok == offer_tok_q);
      end
      if (ld_c_valid && !c_skip) begin
        assume (!closing[c_pair]);
      end
      if (sym_a_req) begin
        assume (work[sym_a_pair] == 0);
      end
    end
  end

  // A buffer ports of each pair
  wire [1:0] wr_here;
  wire [1:0] sym_here;
  wire [1:0] pow_here;

  for (genvar gp = 0; gp < PC_NPAIR; gp++) begin : g_abuf
    assign wr_here[gp] = dut.wr_valid_q && dut.wr_pair_q == gp;
    assign sym_here[gp] = sym_a_req && sym_a_pair == gp;
    assign pow_here[gp] = inv_a_gnt && pow_a_pair == gp;

    always_comb begin
      if (rst_n) begin
        // One access per cycle, and a write only for a subcarrier held
        a_a_one_access: assert (2'(wr_here[gp]) + 2'(sym_here[gp]) + 2'(pow_here[gp]) <= 2'd1);
        a_a_wr_held: assert (!wr_here[gp] || work[gp] != 0);

        // The closing token leaves last, with nothing else of its pair
        // behind it in the inverse
        if (t_pop && !t_skip && t_close && t_pair == gp) begin
          a_a_close_last: assert (work[gp] == 1);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_a_gnt_req: assert (!inv_a_gnt || pow_a_req);
    end
  end

endmodule
