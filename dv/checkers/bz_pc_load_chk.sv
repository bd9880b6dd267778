// Assertions on the precoder loader: channel stream, queue pops, tokens and
// Gram words, slot records, H plane banks and pair ownership
module bz_pc_load_chk (
    clk,
    rst_n,
    s_chn_tvalid,
    s_chn_tready,
    s_chn_tdata,
    s_chn_tuser,
    s_chn_tlast,
    ctl_desc_valid,
    ctl_desc,
    ld_desc_take,
    ld_c_valid,
    inv_c_ready,
    ld_c_word,
    ld_c_mask,
    ld_c_tok,
    pow_h_req,
    pow_h_pair,
    ld_h_gnt,
    ant_h_req,
    ant_h_pair,
    pow_prep_done,
    ant_use_done,
    ld_alloc,
    ld_slot_valid,
    sym_slot_ready,
    ld_slot,
    ld_chn_err,
    state,
    beat_end,
    prep_busy,
    use_busy,
    row_wr,
    row_pair,
    tok_push,
    tok_push_tok,
    tokq_in_ready,
    cwq_push,
    cwq_in_ready,
    cwq_pop,
    cwq_valid,
    slot_push,
    slotq_in_ready,
    complete,
    ctok,
    gram_out_valid,
    norm_busy,
    ledger_wr,
    ledger_use,
    use_owned,
    resv
);

  `include "bz_pc_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_chn_tvalid;
  input logic s_chn_tready;
  input logic [PC_AXIS_W-1:0] s_chn_tdata;
  input logic [PC_CHN_TUSER_W-1:0] s_chn_tuser;
  input logic s_chn_tlast;
  input logic ctl_desc_valid;
  // Only the tag is checked here
  // verilator lint_off UNUSEDSIGNAL
  input logic [PC_DESC_W-1:0] ctl_desc;
  // verilator lint_on UNUSEDSIGNAL
  input logic ld_desc_take;
  input logic ld_c_valid;
  input logic inv_c_ready;
  input logic [PC_CWORD_W-1:0] ld_c_word;
  input logic [PC_MASK_W-1:0] ld_c_mask;
  input logic [PC_TOK_W-1:0] ld_c_tok;
  input logic pow_h_req;
  input logic pow_h_pair;
  input logic ld_h_gnt;
  input logic ant_h_req;
  input logic ant_h_pair;
  input logic [PC_NPAIR-1:0] pow_prep_done;
  input logic [PC_NPAIR-1:0] ant_use_done;
  input logic [PC_NPAIR-1:0] ld_alloc;
  input logic ld_slot_valid;
  input logic sym_slot_ready;
  input logic [PC_SLOT_W-1:0] ld_slot;
  input logic ld_chn_err;
  input logic [1:0] state;
  input logic beat_end;
  input logic [PC_NPAIR-1:0] prep_busy;
  input logic [PC_NPAIR-1:0] use_busy;
  input logic row_wr;
  input logic row_pair;
  input logic tok_push;
  input logic [PC_TOK_W-1:0] tok_push_tok;
  input logic tokq_in_ready;
  input logic cwq_push;
  input logic cwq_in_ready;
  input logic cwq_pop;
  input logic cwq_valid;
  input logic slot_push;
  input logic slotq_in_ready;
  input logic complete;
  input logic [1:0] ctok;
  input logic gram_out_valid;
  input logic norm_busy;
  input logic [4:0] ledger_wr;
  input logic [4:0] ledger_use;
  input logic use_owned;
  input logic resv;

  localparam int TokTagLsb = PC_TOK_TAG_LSB;

  logic [PC_TAG_W-1:0] take_tag_q;
  logic [PC_TAG_W-1:0] rec_tag_q;
  logic [PC_TAG_W-1:0] tok_tag_q;
  logic tok_seen_q;
  logic tok_closed_q;
  logic [6:0] c_gap_q;
  logic c_any_q;
  logic [6:0] complete_gap_q;
  logic complete_any_q;
  logic [7:0] pair_work_q[PC_NPAIR];
  logic [PC_NPAIR-1:0] pair_closed_q;
  logic c_xfer;
  logic [PC_TAG_W-1:0] c_tag;

  assign c_xfer = ld_c_valid && inv_c_ready;
  assign c_tag  = ld_c_tok[TokTagLsb+:PC_TAG_W];

  // Tags taken, records pushed, tokens handed on; C word spacing; loader work
  // per pair (tokens queued but not yet taken by the inverse)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_tag_q <= '0;
      rec_tag_q <= '0;
      tok_tag_q <= '0;
      tok_seen_q <= 1'b0;
      tok_closed_q <= 1'b0;
      c_gap_q <= '0;
      c_any_q <= 1'b0;
      complete_gap_q <= '0;
      complete_any_q <= 1'b0;
      for (int p = 0; p < PC_NPAIR; p++) pair_work_q[p] <= '0;
      pair_closed_q <= '0;
    end else begin
      if (ld_desc_take) take_tag_q <= take_tag_q + 1'b1;
      if (ld_slot_valid && sym_slot_ready) rec_tag_q <= rec_tag_q + 1'b1;
      if (c_xfer) begin
        tok_seen_q   <= 1'b1;
        tok_tag_q    <= c_tag;
        tok_closed_q <= ld_c_tok[PC_TOK_ABORT_BIT] || ld_c_tok[PC_TOK_LAST_BIT];
      end
      if (c_xfer && !ld_c_tok[PC_TOK_ABORT_BIT]) begin
        c_gap_q <= '0;
        c_any_q <= 1'b1;
      end else if (c_gap_q != 7'd127) begin
        c_gap_q <= c_gap_q + 1'b1;
      end
      if (complete) begin
        complete_gap_q <= '0;
        complete_any_q <= 1'b1;
      end else if (complete_gap_q != 7'd127) begin
        complete_gap_q <= complete_gap_q + 1'b1;
      end
      // A pair's slot is closed to the inverse by its last token or the abort
      // of its erase, and only then may the power unit end it
      for (int p = 0; p < PC_NPAIR; p++) begin
        if (pow_prep_done[p]) begin
          pair_closed_q[p] <= 1'b0;
        end else if (c_xfer && ld_c_tok[PC_TOK_PAIR_BIT] == p &&
                     (ld_c_tok[PC_TOK_LAST_BIT] ||
                      (ld_c_tok[PC_TOK_ABORT_BIT] && !ld_c_tok[PC_TOK_FIRST_BIT]))) begin
          pair_closed_q[p] <= 1'b1;
        end
      end
      for (int p = 0; p < PC_NPAIR; p++) begin
        pair_work_q[p] <= pair_work_q[p] +
            8'(tok_push && !(tok_push_tok[PC_TOK_ABORT_BIT] && tok_push_tok[PC_TOK_FIRST_BIT]) &&
               tok_push_tok[PC_TOK_PAIR_BIT] == p) -
            8'(c_xfer && !(ld_c_tok[PC_TOK_ABORT_BIT] && ld_c_tok[PC_TOK_FIRST_BIT]) &&
               ld_c_tok[PC_TOK_PAIR_BIT] == p);
      end
    end
  end

  // Channel stream
  // Unknown is allowed before the first edge of a reset that starts at time 0
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> s_chn_tready !== 1'b1);

  a_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_chn_tvalid && !s_chn_tready |=> s_chn_tvalid &&
      $stable({s_chn_tdata, s_chn_tuser, s_chn_tlast}));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_chn_tready, ld_desc_take, ld_c_valid, ld_h_gnt, ld_alloc, ld_slot_valid,
                   ld_chn_err}));

  a_skip_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) state == 2'd3 |-> !s_chn_tready);

  // A packet being discarded moves at one beat a cycle, up to its TLAST in
  // the beat register
  a_drop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) state == 2'd2 && !beat_end |-> s_chn_tready);

  // Queue pops in tag order
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ld_desc_take |-> ctl_desc_valid);

  a_take_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_desc_take |-> ctl_desc[PC_DESC_TAG_LSB+:PC_TAG_W] == take_tag_q);

  // Tokens and Gram words to the inverse
  a_c_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !inv_c_ready |=> ld_c_valid && $stable({ld_c_tok, ld_c_mask}));

  a_c_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !inv_c_ready && !ld_c_tok[PC_TOK_ABORT_BIT] |=> $stable(ld_c_word));

  a_c_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid |-> !$isunknown({ld_c_tok, ld_c_mask}) &&
      (ld_c_tok[PC_TOK_ABORT_BIT] || !$isunknown(ld_c_word)));

  a_c_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !ld_c_tok[PC_TOK_ABORT_BIT] && c_any_q |-> c_gap_q >= 7'd63);

  // A token keeps the slot of the one before or opens the next, and nothing
  // of a slot follows its last or abort token
  a_tok_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && tok_seen_q |->
      (tok_closed_q ? c_tag == tok_tag_q + 1'b1 : c_tag == tok_tag_q));

  a_tok_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_c_valid && !ld_c_tok[PC_TOK_ABORT_BIT] && ld_c_tok[PC_TOK_FIRST_BIT] |->
      ld_c_tok[PC_TOK_K_LSB+:8] == 8'd0);

  // Queues: no push when full, no pop when empty
  a_tokq_push :
  assert property (@(posedge clk) disable iff (!rst_n) tok_push |-> tokq_in_ready);

  a_cwq_push :
  assert property (@(posedge clk) disable iff (!rst_n) cwq_push |-> cwq_in_ready);

  a_cwq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cwq_pop |-> cwq_valid);

  a_slotq_push :
  assert property (@(posedge clk) disable iff (!rst_n) slot_push |-> slotq_in_ready);

  a_ctok_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ctok <= 2'd2);

  // Records in tag order
  a_rec_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_slot_valid |-> ld_slot[PC_SLOT_TAG_LSB+:PC_TAG_W] == rec_tag_q);

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_slot_valid && !sym_slot_ready |=> ld_slot_valid && $stable(ld_slot));

  // The Gram engine and normalization take one subcarrier at a time
  a_complete_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && complete_any_q |-> complete_gap_q >= 7'd63);

  a_norm_free :
  assert property (@(posedge clk) disable iff (!rst_n) gram_out_valid |-> !norm_busy);

  // H plane banks, at the requests: one access per bank and cycle, writes
  // only into an owned pair and only when reserved, reads of the power unit
  // only from a pair being prepared
  a_bank_wr_ant :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_wr && ant_h_req |-> row_pair != ant_h_pair);

  a_bank_wr_pow :
  assert property (@(posedge clk) disable iff (!rst_n) row_wr |-> !ld_h_gnt);

  a_bank_ant_pow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_h_req && pow_h_req |-> ant_h_pair != pow_h_pair);

  a_wr_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) row_wr |-> resv);

  a_gnt_resv :
  assert property (@(posedge clk) disable iff (!rst_n) ld_h_gnt == !resv);

  a_wr_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_wr |-> prep_busy[row_pair] && use_busy[row_pair]);

  a_pow_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pow_h_req |-> prep_busy[pow_h_pair]);

  a_ant_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_h_req |-> use_busy[ant_h_pair] && !prep_busy[ant_h_pair]);

  // Pairs: allocated only when free, released in slot order, never with
  // loader work of the slot still queued
  a_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ld_alloc));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_alloc != '0 |-> $past((prep_busy & ld_alloc) == '0 && (use_busy & ld_alloc) == '0));

  a_prep_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pow_prep_done));

  a_use_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ant_use_done));

  a_prep_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_prep_done != '0 |-> (pair_closed_q & pow_prep_done) != '0);

  a_use_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_use_done != '0 |-> ledger_wr != ledger_use);

  a_prep_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_prep_done != '0 |-> (prep_busy & pow_prep_done) != '0);

  a_use_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_use_done != '0 && use_owned |-> (use_busy & ant_use_done) != '0);

  for (genvar gp = 0; gp < PC_NPAIR; gp++) begin : g_pair
    a_release_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        pow_prep_done[gp] |-> pair_work_q[gp] == '0);
  end

endmodule

bind bz_pc_load bz_pc_load_chk u_bz_pc_load_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_chn_tvalid(s_chn_tvalid),
    .s_chn_tready(s_chn_tready),
    .s_chn_tdata(s_chn_tdata),
    .s_chn_tuser(s_chn_tuser),
    .s_chn_tlast(s_chn_tlast),
    .ctl_desc_valid(ctl_desc_valid),
    .ctl_desc(ctl_desc),
    .ld_desc_take(ld_desc_take),
    .ld_c_valid(ld_c_valid),
    .inv_c_ready(inv_c_ready),
    .ld_c_word(ld_c_word),
    .ld_c_mask(ld_c_mask),
    .ld_c_tok(ld_c_tok),
    .pow_h_req(pow_h_req),
    .pow_h_pair(pow_h_pair),
    .ld_h_gnt(ld_h_gnt),
    .ant_h_req(ant_h_req),
    .ant_h_pair(ant_h_pair),
    .pow_prep_done(pow_prep_done),
    .ant_use_done(ant_use_done),
    .ld_alloc(ld_alloc),
    .ld_slot_valid(ld_slot_valid),
    .sym_slot_ready(sym_slot_ready),
    .ld_slot(ld_slot),
    .ld_chn_err(ld_chn_err),
    .state(ld_state_q),
    .beat_end(ld_in_end),
    .prep_busy(ld_prep_q),
    .use_busy(ld_use_q),
    .row_wr(ld_row_done),
    .row_pair(ld_cur_pair),
    .tok_push(ld_tok_push),
    .tok_push_tok(ld_tok),
    .tokq_in_ready(ld_tokq_in_ready),
    .cwq_push(ld_norm_valid),
    .cwq_in_ready(ld_cwq_in_ready),
    .cwq_pop(ld_cwq_pop_q),
    .cwq_valid(ld_cwq_valid),
    .slot_push(ld_rec_push_q),
    .slotq_in_ready(ld_slotq_in_ready),
    .complete(ld_complete),
    .ctok(ld_ctok_q),
    .gram_out_valid(ld_gram_out_valid),
    .norm_busy(ld_norm_busy),
    .ledger_wr(ld_led_wr_q),
    .ledger_use(ld_led_use_q),
    .use_owned(ld_use_owned),
    .resv(ld_resv)
);
