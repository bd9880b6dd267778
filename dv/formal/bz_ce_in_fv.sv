// Formal harness of the estimator ingress: pilot RAM ownership, one access a
// cycle on the pilot RAMs, and a held token whose fields stay in range
module bz_ce_in_fv (
    input logic clk,
    input logic rst_n,
    input logic s_pil_tvalid,
    input logic [7:0] s_pil_tuser,
    input logic s_pil_tlast,
    input logic ctrl_desc_valid,
    input logic [40:0] ctrl_desc_rec,
    input logic idft_tok_ready,
    input logic idft_pil_rd_en,
    input logic [10:0] idft_pil_rd_addr,
    input logic idft_pil_release
);

  `include "bz_ce_defs.vh"

  localparam [1:0] IN_DATA = 2'd1;

  logic s_pil_tready;
  logic in_desc_pop;
  logic in_tok_valid;
  logic [CE_REC_W-1:0] in_tok_rec;
  logic [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_a;
  logic [CE_NLANE*CE_PIL_WORD_W-1:0] in_pil_rd_b;
  logic [1:0] in_err_inc;

  bz_ce_in dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_pil_tvalid(s_pil_tvalid),
      .s_pil_tready(s_pil_tready),
      .s_pil_tdata({CE_AXIS_W{1'b0}}),
      .s_pil_tuser(s_pil_tuser),
      .s_pil_tlast(s_pil_tlast),
      .ctrl_desc_valid(ctrl_desc_valid),
      .ctrl_desc_rec(ctrl_desc_rec),
      .in_desc_pop(in_desc_pop),
      .in_tok_valid(in_tok_valid),
      .in_tok_rec(in_tok_rec),
      .idft_tok_ready(idft_tok_ready),
      .idft_pil_rd_en(idft_pil_rd_en),
      .idft_pil_rd_addr(idft_pil_rd_addr),
      .in_pil_rd_a(in_pil_rd_a),
      .in_pil_rd_b(in_pil_rd_b),
      .idft_pil_release(idft_pil_release),
      .in_err_inc(in_err_inc)
  );

  wire hand = in_tok_valid && idft_tok_ready;
  wire hand_live = hand && !in_tok_rec[CE_REC_ERASED_BIT];
  wire wr = dut.in_wr_a || dut.in_wr_b;
  wire pipe_empty = dut.in_valid_q == '0 && !dut.in_valid_s5 && dut.in_done_q == '0 &&
      !dut.in_done_s5;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The IDFT phase holds the pilot RAMs from the hand-over of a slot that is
  // not erased to its release
  logic idft_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idft_q <= 1'b0;
    end else if (hand_live) begin
      idft_q <= 1'b1;
    end else if (idft_pil_release) begin
      idft_q <= 1'b0;
    end
  end

  // Field limits of a queued descriptor, which the control unit's proof gives
  function automatic logic in_range(input logic [CE_REC_W-1:0] rec);
    logic [1:0] ncode;
    logic [CE_L_W-1:0] len;
    logic [CE_M_W-1:0] noise_m;
    logic [CE_Q_W-1:0] root;
    ncode = rec[CE_REC_NCODE_LSB+:2];
    len = rec[CE_REC_L_LSB+:CE_L_W];
    noise_m = rec[CE_REC_M_LSB+:CE_M_W];
    root = rec[CE_REC_Q_LSB+:CE_Q_W];
    return ncode <= CE_N256 && len != 0 && 9'(len) <= (9'd12 << ncode) &&
        noise_m <= CE_M_MAX && 9'(len) + (9'd1 << noise_m) <= (9'd16 << ncode) && root[0] &&
        10'(root) < (10'd128 << ncode);
  endfunction

  // IDFT rules: it reads and releases only while it holds the RAMs
  always_comb begin
    if (rst_n) begin
      assume (!ctrl_desc_valid || in_range(ctrl_desc_rec));
      assume (!idft_pil_rd_en || idft_q);
      assume (!idft_pil_release || idft_q);
    end
  end

  logic past_ok = 1'b0;
  logic past_offer;
  logic [CE_REC_W-1:0] past_rec;
  logic past_head;
  logic [CE_REC_W-1:0] past_head_rec;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_offer <= in_tok_valid && !idft_tok_ready;
    past_rec <= in_tok_rec;
    past_head <= ctrl_desc_valid && !in_desc_pop;
    past_head_rec <= ctrl_desc_rec;
  end

  wire stepped = past_ok && rst_n;

  // Queue rule: the head stays, with its record, until the ingress pops it
  always_comb begin
    if (stepped && past_head) begin
      assume (ctrl_desc_valid && ctrl_desc_rec == past_head_rec);
    end
  end

  wire [4:0] done_bits = {dut.in_done_q, dut.in_done_s5};
  wire one_done = done_bits != 0 && (done_bits & (done_bits - 1'b1)) == 0;

  // Induction helpers: while the IDFT holds the RAMs, or a finished slot
  // waits for it, the ingress has no block open and nothing left to write
  always_comb begin
    if (rst_n) begin
      h_owner: assert (dut.in_ram_idft_q == idft_q);
      h_head: assert (dut.in_desc_valid_q == (stepped && past_head));
      h_done_valid: assert ((dut.in_done_q & ~dut.in_valid_q) == '0 &&
          (!dut.in_done_s5 || dut.in_valid_s5));
      h_wait: assert (dut.in_tok_wait_q == (dut.in_done_q != '0 || dut.in_done_s5));
      if ((dut.in_blk_q && !dut.in_erased_q) || dut.in_state_q == IN_DATA) begin
        h_open: assert (!dut.in_tok_valid_q && !dut.in_tok_wait_q);
      end
      if (dut.in_blk_q || dut.in_state_q == IN_DATA || dut.in_tok_wait_q) begin
        h_slot_range: assert (in_range(dut.in_slot_rec_q));
      end
      if (dut.in_tok_wait_q) begin
        h_wait_closed: assert (!dut.in_blk_q && dut.in_state_q != IN_DATA &&
            !dut.in_tok_valid_q && !idft_q && one_done);
      end
      if (idft_q || (in_tok_valid && !in_tok_rec[CE_REC_ERASED_BIT])) begin
        h_closed: assert (!dut.in_blk_q && dut.in_state_q != IN_DATA && pipe_empty &&
            !dut.in_tok_wait_q);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_n_no_write_owned: assert (!idft_q || !wr);
      a_n_one_access: assert (!(wr && idft_pil_rd_en));
      a_n_tok_range: assert (!in_tok_valid || in_range(in_tok_rec));
      a_n_tok_after_writes: assert (!(in_tok_valid && !in_tok_rec[CE_REC_ERASED_BIT]) ||
          pipe_empty);
      a_n_owned_no_token: assert (!idft_q || !(in_tok_valid && !in_tok_rec[CE_REC_ERASED_BIT]));
    end
  end

  always_ff @(posedge clk) begin
    if (stepped && past_offer) begin
      a_n_tok_hold: assert (in_tok_valid && in_tok_rec == past_rec);
    end
  end

endmodule
