// Assertions on the estimator ingress: pilot stream, queue pops, slot tokens
// and pilot RAM ownership
module bz_ce_in_chk (
    clk,
    rst_n,
    s_pil_tvalid,
    s_pil_tready,
    s_pil_tdata,
    s_pil_tuser,
    s_pil_tlast,
    ctrl_desc_valid,
    ctrl_desc_rec,
    in_desc_pop,
    in_tok_valid,
    in_tok_rec,
    idft_tok_ready,
    idft_pil_rd_en,
    idft_pil_release,
    in_err_inc,
    wr_a,
    wr_b,
    wr_pending
);

  `include "bz_ce_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_pil_tvalid;
  input logic s_pil_tready;
  input logic [CE_AXIS_W-1:0] s_pil_tdata;
  input logic [CE_PIL_TUSER_W-1:0] s_pil_tuser;
  input logic s_pil_tlast;
  input logic ctrl_desc_valid;
  // Only the tag is checked here
  // verilator lint_off UNUSEDSIGNAL
  input logic [CE_REC_W-1:0] ctrl_desc_rec;
  // verilator lint_on UNUSEDSIGNAL
  input logic in_desc_pop;
  input logic in_tok_valid;
  input logic [CE_REC_W-1:0] in_tok_rec;
  input logic idft_tok_ready;
  input logic idft_pil_rd_en;
  input logic idft_pil_release;
  input logic [1:0] in_err_inc;
  input logic wr_a;
  input logic wr_b;
  input logic wr_pending;

  logic [CE_TAG_W-1:0] pop_tag_q;
  logic [CE_TAG_W-1:0] tok_tag_q;
  logic owned_q;
  logic tok_xfer;

  assign tok_xfer = in_tok_valid && idft_tok_ready;

  // Slots taken from the queue and slots handed on, and the IDFT's ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_tag_q <= '0;
      tok_tag_q <= '0;
      owned_q   <= 1'b0;
    end else begin
      if (in_desc_pop) begin
        pop_tag_q <= pop_tag_q + 1'b1;
      end
      if (tok_xfer) begin
        tok_tag_q <= tok_tag_q + 1'b1;
      end
      if (tok_xfer && !in_tok_rec[CE_REC_ERASED_BIT]) begin
        owned_q <= 1'b1;
      end else if (idft_pil_release) begin
        owned_q <= 1'b0;
      end
    end
  end

  // Pilot stream
  // Unknown is allowed before the first edge of a reset that starts at time 0
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> s_pil_tready !== 1'b1);

  a_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_pil_tvalid && !s_pil_tready |=> s_pil_tvalid &&
      $stable({s_pil_tdata, s_pil_tuser, s_pil_tlast}));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_pil_tready, in_desc_pop, in_tok_valid, in_err_inc}));

  a_err_amount :
  assert property (@(posedge clk) disable iff (!rst_n) in_err_inc <= 2'd2);

  // Queue pops in tag order
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) in_desc_pop |-> ctrl_desc_valid);

  a_pop_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_desc_pop |-> ctrl_desc_rec[CE_REC_TAG_LSB+:CE_TAG_W] == pop_tag_q);

  // Exactly one token per slot taken, in order
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tok_valid && !idft_tok_ready |=> in_tok_valid && $stable(in_tok_rec));

  a_tok_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_tok_valid |-> !$isunknown(in_tok_rec));

  a_tok_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tok_valid |-> in_tok_rec[CE_REC_TAG_LSB+:CE_TAG_W] == tok_tag_q);

  a_slots_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_tag_q - tok_tag_q <= CE_TAG_W'(1) && (in_tok_valid -> pop_tag_q - tok_tag_q == CE_TAG_W'(1)));

  // Pilot RAMs: one access per bank, no write while the IDFT owns them
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !((wr_a || wr_b) && idft_pil_rd_en));

  a_no_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) owned_q |-> !wr_a && !wr_b);

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) idft_pil_rd_en |-> owned_q);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) idft_pil_release |-> owned_q);

  a_tok_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tok_valid && !in_tok_rec[CE_REC_ERASED_BIT] |-> !wr_pending);

  a_owned_no_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      owned_q |-> !(in_tok_valid && !in_tok_rec[CE_REC_ERASED_BIT]));

endmodule

bind bz_ce_in bz_ce_in_chk u_bz_ce_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_pil_tvalid(s_pil_tvalid),
    .s_pil_tready(s_pil_tready),
    .s_pil_tdata(s_pil_tdata),
    .s_pil_tuser(s_pil_tuser),
    .s_pil_tlast(s_pil_tlast),
    .ctrl_desc_valid(ctrl_desc_valid),
    .ctrl_desc_rec(ctrl_desc_rec),
    .in_desc_pop(in_desc_pop),
    .in_tok_valid(in_tok_valid),
    .in_tok_rec(in_tok_rec),
    .idft_tok_ready(idft_tok_ready),
    .idft_pil_rd_en(idft_pil_rd_en),
    .idft_pil_release(idft_pil_release),
    .in_err_inc(in_err_inc),
    .wr_a(in_wr_a),
    .wr_b(in_wr_b),
    .wr_pending((|in_valid_q) || in_valid_s5)
);
