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

  // Power unit rule: a read request is held, with its pair and subcarrier,
  // until the grant
  logic pow_wait_q;
  logic pow_pair_q;
  logic [PC_AADDR_W-1:0] pow_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_wait_q <= 1'b0;
    end else begin
      pow_wait_q <= pow_a_req && !inv_a_gnt;
    end
  end

  always_ff @(posedge clk) begin
    pow_pair_q <= pow_a_pair;
    pow_addr_q <= pow_a_addr;
  end

  always_comb begin
    if (rst_n && pow_wait_q) begin
      assume (pow_a_req && pow_a_pair == pow_pair_q && pow_a_addr == pow_addr_q);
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

  // A buffer ports of each pair. The power unit's read is the inverse's own,
  // of the request it holds.
  wire [1:0] wr_here;
  wire [1:0] sym_here;
  wire [1:0] pow_here;
  logic pow_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_read_q <= 1'b0;
    end else begin
      pow_read_q <= pow_here != '0;
    end
  end

  for (genvar gp = 0; gp < PC_NPAIR; gp++) begin : g_abuf
    assign wr_here[gp] = dut.wr_valid_q && dut.wr_pair_q == gp;
    assign sym_here[gp] = sym_a_req && sym_a_pair == gp;
    assign pow_here[gp] = dut.g_abuf[gp].pow_here;

    always_comb begin
      if (rst_n) begin
        // One access per cycle, and a write only for a subcarrier held
        a_a_one_access: assert (2'(wr_here[gp]) + 2'(sym_here[gp]) + 2'(pow_here[gp]) <= 2'd1);
        a_a_wr_held: assert (!wr_here[gp] || work[gp] != 0);

        // A power read serves the request held, at its pair and subcarrier
        a_a_pow_read: assert (!pow_here[gp] || (pow_a_req && pow_a_pair == gp &&
            dut.ram_addr[PC_AADDR_W*gp+:PC_AADDR_W] == pow_a_addr));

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
      // The grant comes in the cycle after the read, the request still held
      a_a_gnt_read: assert (inv_a_gnt == pow_read_q);
      a_a_gnt_req: assert (!inv_a_gnt || pow_a_req);
    end
  end

`ifndef PC_FV_NO_HELPERS
  // Induction helpers. Busy engines run from the release pointer to the take
  // pointer, and the k-th token with an A word in the queue belongs to the
  // k-th of them, with its pair. Engines are started, finish, are written
  // and released in that order, and the closing token of a pair is the last
  // token of that pair in the queue.
  function automatic logic [2:0] eng_add(input logic [2:0] e, input logic [4:0] n);
    return 3'((5'(e) + n) % 5'd7);
  endfunction

  wire [2:0] rel = dut.rel_ptr_q;
  wire [3:0] q_rd = dut.u_tokq.rd_ptr_q;
  wire [4:0] q_count = dut.u_tokq.count_q;
  wire [2:0] n_fe = 3'(dut.u_front.fe_valid_s1) + 3'(dut.u_front.fe_valid_s2) +
      3'(dut.u_front.fe_valid_s3);
  wire [6:0] running;
  logic [4:0] n_busy;
  logic [4:0] n_written;
  logic [4:0] a_before[17];
  logic [4:0] q_work[PC_NPAIR];
  logic [1:0] q_closing[PC_NPAIR];
  wire [PC_TOK_W-1:0] q_tok[16];
  wire [15:0] q_valid;
  wire [15:0] q_aword;

  assign running[0] = dut.g_eng[0].u_eng.running_q;
  assign running[1] = dut.g_eng[1].u_eng.running_q;
  assign running[2] = dut.g_eng[2].u_eng.running_q;
  assign running[3] = dut.g_eng[3].u_eng.running_q;
  assign running[4] = dut.g_eng[4].u_eng.running_q;
  assign running[5] = dut.g_eng[5].u_eng.running_q;
  assign running[6] = dut.g_eng[6].u_eng.running_q;

  for (genvar gi = 0; gi < 16; gi++) begin : g_q
    assign q_tok[gi] = dut.u_tokq.mem_q[4'(q_rd + 4'(gi))];
    assign q_valid[gi] = 5'(gi) < q_count;
    assign q_aword[gi] = q_valid[gi] && !q_tok[gi][PC_TOK_ABORT_BIT];
  end

  always_comb begin
    n_busy = 5'($countones(dut.eng_busy_q));
    n_written = 5'($countones(dut.eng_written_q));
    a_before[0] = '0;
    for (int i = 0; i < 16; i++) a_before[i+1] = a_before[i] + 5'(q_aword[i]);
    for (int p = 0; p < PC_NPAIR; p++) begin
      q_work[p] = '0;
      q_closing[p] = '0;
      for (int i = 0; i < 16; i++) begin
        if (q_valid[i] && !(q_tok[i][PC_TOK_ABORT_BIT] && q_tok[i][PC_TOK_FIRST_BIT]) &&
            q_tok[i][PC_TOK_PAIR_BIT] == p) begin
          q_work[p] = q_work[p] + 1'b1;
          if (q_tok[i][PC_TOK_LAST_BIT] || q_tok[i][PC_TOK_ABORT_BIT]) begin
            q_closing[p] = q_closing[p] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      h_ptrs: assert (rel <= 3'd6 && dut.take_ptr_q <= 3'd6 && dut.load_ptr_q <= 3'd6 &&
          dut.wr_ptr_q <= 3'd6 && (!dut.wr_valid_q || dut.wr_eng_q <= 3'd6));
      h_queue: assert (q_count <= 5'd16 && dut.u_tokq.wr_ptr_q == 4'(q_rd + 4'(q_count)));
      h_engines: assert (a_before[16] == n_busy && n_busy <= 5'd7 &&
          dut.take_ptr_q == eng_add(rel, n_busy));
      h_front: assert (n_fe <= 3'd1 && 5'(n_fe) <= n_busy &&
          dut.load_ptr_q == eng_add(rel, n_busy - 5'(n_fe)));
      h_write: assert (n_written + 5'(dut.wr_valid_q) <= n_busy - 5'(n_fe) &&
          dut.wr_ptr_q == eng_add(rel, n_written + 5'(dut.wr_valid_q)));
      if (dut.wr_valid_q) begin
        h_write_eng: assert (dut.wr_eng_q == eng_add(rel, n_written) &&
            dut.wr_pair_q == dut.eng_pair[dut.wr_eng_q]);
      end
      h_work0: assert (work[0] == q_work[0] && closing[0] == (q_closing[0] != 0) &&
          q_closing[0] <= 2'd1);
      h_work1: assert (work[1] == q_work[1] && closing[1] == (q_closing[1] != 0) &&
          q_closing[1] <= 2'd1);

      // A request is held from its take to its grant
      h_pow_pend: assert (!(dut.pow_pend_q && dut.pow_gnt_q) && (!dut.pow_pend_q ||
          (pow_a_req && pow_a_pair == dut.pow_pend_pair_q && pow_a_addr == dut.pow_pend_addr_q)));
    end
  end

  for (genvar gi = 0; gi < 16; gi++) begin : g_q_help
    wire own = q_valid[gi] && !(q_tok[gi][PC_TOK_ABORT_BIT] && q_tok[gi][PC_TOK_FIRST_BIT]);
    wire close = q_tok[gi][PC_TOK_LAST_BIT] || q_tok[gi][PC_TOK_ABORT_BIT];
    logic later_same;

    always_comb begin
      later_same = 1'b0;
      for (int j = gi + 1; j < 16; j++) begin
        if (q_valid[j] && !(q_tok[j][PC_TOK_ABORT_BIT] && q_tok[j][PC_TOK_FIRST_BIT]) &&
            q_tok[j][PC_TOK_PAIR_BIT] == q_tok[gi][PC_TOK_PAIR_BIT]) begin
          later_same = 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n && q_aword[gi]) begin
        h_q_engine: assert (dut.eng_pair[eng_add(rel, a_before[gi])] ==
            q_tok[gi][PC_TOK_PAIR_BIT]);
      end
      // Nothing of a pair follows its closing token
      if (rst_n && own && close) begin
        h_q_close_last: assert (!later_same);
      end
    end
  end

  for (genvar ge = 0; ge < 7; ge++) begin : g_eng_help
    wire [2:0] place = 3'((ge + 7 - rel) % 7);

    always_comb begin
      if (rst_n) begin
        h_busy: assert (dut.eng_busy_q[ge] == (5'(place) < n_busy));
        h_written: assert (dut.eng_written_q[ge] == (5'(place) < n_written));
        if (5'(place) >= n_written + 5'(dut.wr_valid_q) &&
            5'(place) < n_busy - 5'(n_fe)) begin
          h_run_or_ready: assert (running[ge] != dut.eng_ready_q[ge]);
        end else begin
          h_idle: assert (!running[ge] && !dut.eng_ready_q[ge]);
        end
      end
    end
  end
`endif

endmodule
