// Inverse of the regularized Gram matrix of every subcarrier. A C word is
// equilibrated in the front end and handed to the next of seven identical
// engines in turn, each of which takes about 410 cycles for one subcarrier,
// so seven of them keep up with one word every 64 cycles. Engines finish in
// the order they started, their A words are written to the A buffer of the
// token's pair, and the tokens, abort tokens among them, leave in arrival
// order once their word is written. Pivot clamps of a slot are held until
// its last token leaves and dropped at an abort, so an erased slot never
// counts.
module bz_pc_inv (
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
    pow_a_addr,
    inv_a_gnt,
    inv_a_pow_rdata,
    sym_a_req,
    sym_a_pair,
    sym_a_addr,
    inv_a_sym_rdata,
    inv_clamp_count
);

  `include "bz_pc_defs.vh"

  localparam integer INV_NENG = 7;
  localparam integer INV_NPAD = 8;
  localparam integer INV_ENG_W = 3;
  localparam [INV_ENG_W-1:0] INV_ENG_LAST = 3'd6;
  localparam integer INV_Q_W = 3;
  localparam integer INV_FLOOR_W = 7;
  localparam integer INV_CLAMP_W = 4;
  localparam integer INV_TOKQ_DEPTH = 16;
  localparam integer INV_TOKQ_ADDR_W = 4;
  localparam integer INV_PEND_W = 12;
  localparam integer INV_DRAIN_W = 13;
  localparam [INV_DRAIN_W-1:0] INV_DRAIN_STEP = 13'd15;

  input wire clk;
  input wire rst_n;

  // C words and tokens from the loader
  input wire ld_c_valid;
  output wire inv_c_ready;
  input wire [PC_CWORD_W-1:0] ld_c_word;
  input wire [PC_MASK_W-1:0] ld_c_mask;
  input wire [PC_TOK_W-1:0] ld_c_tok;

  // Tokens to the power unit
  output wire inv_tok_valid;
  input wire pow_tok_ready;
  output wire [PC_TOK_W-1:0] inv_tok;

  // A buffer read ports
  input wire pow_a_req;
  input wire pow_a_pair;
  input wire [PC_AADDR_W-1:0] pow_a_addr;
  output wire inv_a_gnt;
  output wire [PC_AWORD_W-1:0] inv_a_pow_rdata;
  input wire sym_a_req;
  input wire sym_a_pair;
  input wire [PC_AADDR_W-1:0] sym_a_addr;
  output wire [PC_AWORD_W-1:0] inv_a_sym_rdata;

  output wire [INV_CLAMP_W-1:0] inv_clamp_count;

  // Intake
  wire c_take = ld_c_valid && inv_c_ready;
  wire c_abort = ld_c_tok[PC_TOK_ABORT_BIT];
  wire fe_take = c_take && !c_abort;
  wire fe_busy;
  wire fe_load;
  wire [PC_NUSR*PC_CD_W-1:0] fe_bd;
  wire [PC_NOFF*2*PC_CO_W-1:0] fe_bo;
  wire [PC_NUSR*INV_Q_W-1:0] fe_q;
  wire [PC_MASK_W-1:0] fe_mask;
  wire [INV_FLOOR_W-1:0] fe_floor;
  wire [PC_C_EXP_W-1:0] fe_s;
  reg c_open_q;
  reg [INV_ENG_W-1:0] take_ptr_q;
  reg [INV_ENG_W-1:0] load_ptr_q;

  // Engines
  reg [INV_NENG-1:0] eng_busy_q;
  reg [INV_NENG-1:0] eng_ready_q;
  reg [INV_NENG-1:0] eng_written_q;
  wire [INV_NENG*PC_AADDR_W-1:0] eng_k;
  wire [INV_NENG-1:0] eng_pair;
  wire [INV_NENG-1:0] eng_start;
  wire [INV_NENG-1:0] eng_done;
  wire [INV_NENG*PC_AWORD_W-1:0] eng_aword;
  wire [INV_NENG*INV_CLAMP_W-1:0] eng_clamp;

  // A word write
  reg [INV_ENG_W-1:0] wr_ptr_q;
  reg wr_valid_q;
  reg [INV_ENG_W-1:0] wr_eng_q;
  reg wr_pair_q;
  reg [PC_AADDR_W-1:0] wr_addr_q;
  reg [PC_AWORD_W-1:0] wr_data_q;
  wire wr_start;

  // Token queue
  wire tokq_in_ready;
  wire tokq_out_valid;
  wire [PC_TOK_W-1:0] tokq_out;
  // verilator lint_off UNUSEDSIGNAL  // level is for the checker
  wire [INV_TOKQ_ADDR_W:0] tokq_level;
  // verilator lint_on UNUSEDSIGNAL
  reg [INV_ENG_W-1:0] rel_ptr_q;
  wire tok_abort = tokq_out[PC_TOK_ABORT_BIT];
  wire tok_pop = inv_tok_valid && pow_tok_ready;
  wire tok_release = tok_pop && !tok_abort;

  // Clamp count
  reg [INV_PEND_W-1:0] clamp_pend_q;
  reg [INV_DRAIN_W-1:0] clamp_drain_q;
  reg [INV_CLAMP_W-1:0] clamp_out_q;
  wire [INV_CLAMP_W-1:0] clamp_tok;
  wire [INV_PEND_W-1:0] clamp_sum;
  wire [INV_DRAIN_W-1:0] clamp_step;

  // A buffers
  wire [PC_NPAIR-1:0] ram_en;
  wire [PC_NPAIR-1:0] ram_we;
  wire [PC_NPAIR*PC_AADDR_W-1:0] ram_addr;
  wire [PC_NPAIR*PC_AWORD_W-1:0] ram_rdata;
  reg pow_pend_q;
  reg pow_pend_pair_q;
  reg [PC_AADDR_W-1:0] pow_pend_addr_q;
  reg pow_gnt_q;
  wire pow_take;
  wire pow_rd;
  reg pow_rd_q;
  reg pow_pair_q;
  reg sym_rd_q;
  reg sym_pair_q;
  reg [PC_AWORD_W-1:0] pow_rdata_q;
  reg [PC_AWORD_W-1:0] sym_rdata_q;

  // Per-engine state padded to eight entries, so that no pointer reads past
  // the end. The spare entry reads as busy and never ready.
  wire [INV_NPAD-1:0] busy_pad = {{(INV_NPAD - INV_NENG) {1'b1}}, eng_busy_q};
  wire [INV_NPAD-1:0] ready_pad = {{(INV_NPAD - INV_NENG) {1'b0}}, eng_ready_q};
  wire [INV_NPAD-1:0] written_pad = {{(INV_NPAD - INV_NENG) {1'b0}}, eng_written_q};
  wire [INV_NPAD-1:0] pair_pad = {{(INV_NPAD - INV_NENG) {1'b0}}, eng_pair};
  wire [INV_NPAD*PC_AADDR_W-1:0] k_pad = {{((INV_NPAD - INV_NENG) * PC_AADDR_W) {1'b0}}, eng_k};
  wire [INV_NPAD*INV_CLAMP_W-1:0] clamp_pad = {{((INV_NPAD - INV_NENG) * INV_CLAMP_W) {1'b0}}, eng_clamp};
  wire [INV_NPAD*PC_AWORD_W-1:0] aword_pad = {{((INV_NPAD - INV_NENG) * PC_AWORD_W) {1'b0}}, eng_aword};

  assign wr_start  = ready_pad[wr_ptr_q];
  assign clamp_tok = clamp_pad[INV_CLAMP_W*rel_ptr_q+:INV_CLAMP_W];

  function automatic [INV_ENG_W-1:0] next_eng;
    input [INV_ENG_W-1:0] e;
    begin
      next_eng = (e == INV_ENG_LAST) ? {INV_ENG_W{1'b0}} : e + 1'b1;
    end
  endfunction

  // Intake: a C word needs a free engine and the front end, an abort token
  // only room in the queue. Both wait for the same condition, which keeps
  // ready independent of the token.
  assign inv_c_ready = c_open_q && tokq_in_ready && !fe_busy && !busy_pad[take_ptr_q];

  // Closed in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_open_q <= 1'b0;
    end else begin
      c_open_q <= 1'b1;
    end
  end

  bz_pc_inv_front u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .fe_take    (fe_take),
      .fe_word    (ld_c_word),
      .fe_mask    (ld_c_mask),
      .fe_busy    (fe_busy),
      .fe_load    (fe_load),
      .fe_bd      (fe_bd),
      .fe_bo      (fe_bo),
      .fe_q       (fe_q),
      .fe_mask_out(fe_mask),
      .fe_floor   (fe_floor),
      .fe_s       (fe_s)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ptr_q <= {INV_ENG_W{1'b0}};
      load_ptr_q <= {INV_ENG_W{1'b0}};
    end else begin
      if (fe_take) begin
        take_ptr_q <= next_eng(take_ptr_q);
      end
      if (fe_load) begin
        load_ptr_q <= next_eng(load_ptr_q);
      end
    end
  end

  // Engine states: busy from the take until the token leaves, ready from the
  // end of the run until the write, written from the write until the token
  // leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_busy_q <= {INV_NENG{1'b0}};
      eng_ready_q <= {INV_NENG{1'b0}};
      eng_written_q <= {INV_NENG{1'b0}};
    end else begin
      if (fe_take) begin
        eng_busy_q[take_ptr_q] <= 1'b1;
      end
      if (tok_release) begin
        eng_busy_q[rel_ptr_q] <= 1'b0;
        eng_written_q[rel_ptr_q] <= 1'b0;
      end
      eng_ready_q <= (eng_ready_q | eng_done) & ~({{(INV_NENG - 1) {1'b0}}, wr_start} << wr_ptr_q);
      if (wr_valid_q) begin
        eng_written_q[wr_eng_q] <= 1'b1;
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < INV_NENG; e = e + 1) begin : g_eng
      reg [PC_AADDR_W-1:0] tok_k_q;
      reg tok_pair_q;

      assign eng_start[e] = fe_load && (load_ptr_q == e);

      // Subcarrier and pair of the engine's token
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tok_k_q <= {PC_AADDR_W{1'b0}};
          tok_pair_q <= 1'b0;
        end else if (fe_take && (take_ptr_q == e)) begin
          tok_k_q <= ld_c_tok[PC_TOK_K_LSB+:PC_AADDR_W];
          tok_pair_q <= ld_c_tok[PC_TOK_PAIR_BIT];
        end
      end

      assign eng_k[PC_AADDR_W*e+:PC_AADDR_W] = tok_k_q;
      assign eng_pair[e] = tok_pair_q;

      bz_pc_inv_eng u_eng (
          .clk      (clk),
          .rst_n    (rst_n),
          .eng_start(eng_start[e]),
          .eng_bd   (fe_bd),
          .eng_bo   (fe_bo),
          .eng_q    (fe_q),
          .eng_mask (fe_mask),
          .eng_floor(fe_floor),
          .eng_s    (fe_s),
          .eng_done (eng_done[e]),
          .eng_aword(eng_aword[PC_AWORD_W*e+:PC_AWORD_W]),
          .eng_clamp(eng_clamp[INV_CLAMP_W*e+:INV_CLAMP_W])
      );
    end
  endgenerate

  // A word write, engines in turn
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= {INV_ENG_W{1'b0}};
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_start;
      if (wr_start) begin
        wr_ptr_q <= next_eng(wr_ptr_q);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_eng_q  <= {INV_ENG_W{1'b0}};
      wr_pair_q <= 1'b0;
    end else if (wr_start) begin
      wr_eng_q  <= wr_ptr_q;
      wr_pair_q <= pair_pad[wr_ptr_q];
    end
  end

  always @(posedge clk) begin
    if (wr_start) begin
      wr_addr_q <= k_pad[PC_AADDR_W*wr_ptr_q+:PC_AADDR_W];
      wr_data_q <= aword_pad[PC_AWORD_W*wr_ptr_q+:PC_AWORD_W];
    end
  end

  // Tokens in arrival order
  bz_fifo #(
      .WIDTH (PC_TOK_W),
      .DEPTH (INV_TOKQ_DEPTH),
      .ADDR_W(INV_TOKQ_ADDR_W)
  ) u_tokq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (c_take),
      .fifo_in_ready (tokq_in_ready),
      .fifo_in_data  (ld_c_tok),
      .fifo_out_valid(tokq_out_valid),
      .fifo_out_ready(tok_pop),
      .fifo_out_data (tokq_out),
      .fifo_level    (tokq_level)
  );

  assign inv_tok_valid = tokq_out_valid && (tok_abort || written_pad[rel_ptr_q]);
  assign inv_tok = tokq_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_ptr_q <= {INV_ENG_W{1'b0}};
    end else if (tok_release) begin
      rel_ptr_q <= next_eng(rel_ptr_q);
    end
  end

  // Clamps of a slot are summed as its tokens leave and handed to the
  // counter, at most 15 a cycle, once its last token has left
  assign clamp_sum = (tokq_out[PC_TOK_FIRST_BIT] ? {INV_PEND_W{1'b0}} : clamp_pend_q) +
      {{(INV_PEND_W - INV_CLAMP_W) {1'b0}}, clamp_tok};
  assign clamp_step = (clamp_drain_q > INV_DRAIN_STEP) ? INV_DRAIN_STEP : clamp_drain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_pend_q  <= {INV_PEND_W{1'b0}};
      clamp_drain_q <= {INV_DRAIN_W{1'b0}};
      clamp_out_q   <= {INV_CLAMP_W{1'b0}};
    end else begin
      clamp_out_q <= clamp_step[INV_CLAMP_W-1:0];
      if (tok_pop && tok_abort) begin
        clamp_pend_q  <= {INV_PEND_W{1'b0}};
        clamp_drain_q <= clamp_drain_q - clamp_step;
      end else if (tok_release && tokq_out[PC_TOK_LAST_BIT]) begin
        clamp_pend_q  <= {INV_PEND_W{1'b0}};
        clamp_drain_q <= clamp_drain_q - clamp_step + {1'b0, clamp_sum};
      end else begin
        if (tok_release) begin
          clamp_pend_q <= clamp_sum;
        end
        clamp_drain_q <= clamp_drain_q - clamp_step;
      end
    end
  end

  assign inv_clamp_count = clamp_out_q;

  // A buffer ports. The write wins, the symbols unit reads the other pair
  // and is always granted, and the power unit takes what is left. The power
  // request is registered here and its grant comes from a flop in the cycle
  // after the read, so no request reaches the grant within a cycle. The read
  // data are then valid from the cycle after the grant and hold until the
  // next power read, which cannot come before the unit's next request.
  assign pow_take = pow_a_req && !pow_pend_q && !pow_gnt_q;
  assign pow_rd = pow_pend_q && !(wr_valid_q && (wr_pair_q == pow_pend_pair_q)) &&
      !(sym_a_req && (sym_a_pair == pow_pend_pair_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_pend_q <= 1'b0;
      pow_gnt_q  <= 1'b0;
    end else begin
      pow_gnt_q <= pow_rd;
      if (pow_rd) begin
        pow_pend_q <= 1'b0;
      end else if (pow_take) begin
        pow_pend_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_pend_pair_q <= 1'b0;
    end else if (pow_take) begin
      pow_pend_pair_q <= pow_a_pair;
    end
  end

  always @(posedge clk) begin
    if (pow_take) begin
      pow_pend_addr_q <= pow_a_addr;
    end
  end

  assign inv_a_gnt = pow_gnt_q;

  genvar p;
  generate
    for (p = 0; p < PC_NPAIR; p = p + 1) begin : g_abuf
      wire wr_here = wr_valid_q && (wr_pair_q == p);
      wire sym_here = sym_a_req && (sym_a_pair == p);
      wire pow_here = pow_rd && (pow_pend_pair_q == p);

      assign ram_en[p] = wr_here || sym_here || pow_here;
      assign ram_we[p] = wr_here;
      assign ram_addr[PC_AADDR_W*p+:PC_AADDR_W] = wr_here ? wr_addr_q : (sym_here ? sym_a_addr : pow_pend_addr_q);

      bz_ram_sp #(
          .WIDTH (PC_AWORD_W),
          .DEPTH (PC_NMAX),
          .ADDR_W(PC_AADDR_W)
      ) u_abuf (
          .clk      (clk),
          .ram_en   (ram_en[p]),
          .ram_we   (ram_we[p]),
          .ram_addr (ram_addr[PC_AADDR_W*p+:PC_AADDR_W]),
          .ram_wdata(wr_data_q),
          .ram_rdata(ram_rdata[PC_AWORD_W*p+:PC_AWORD_W])
      );
    end
  endgenerate

  // Read data, registered once after the macro for PC_RD_LAT = 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_rd_q <= 1'b0;
      sym_rd_q <= 1'b0;
      pow_pair_q <= 1'b0;
      sym_pair_q <= 1'b0;
    end else begin
      pow_rd_q <= pow_rd;
      sym_rd_q <= sym_a_req;
      pow_pair_q <= pow_pend_pair_q;
      sym_pair_q <= sym_a_pair;
    end
  end

  always @(posedge clk) begin
    if (pow_rd_q) begin
      pow_rdata_q <= ram_rdata[PC_AWORD_W*pow_pair_q+:PC_AWORD_W];
    end
    if (sym_rd_q) begin
      sym_rdata_q <= ram_rdata[PC_AWORD_W*sym_pair_q+:PC_AWORD_W];
    end
  end

  assign inv_a_pow_rdata = pow_rdata_q;
  assign inv_a_sym_rdata = sym_rdata_q;

endmodule
