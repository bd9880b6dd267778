// Assertions on the precoder's symbols unit: symbol stream, slot records,
// item issue, FIFOs, A buffer reads and releases
module bz_pc_sym_chk (
    clk,
    rst_n,
    s_sym_tvalid,
    s_sym_tready,
    s_sym_tdata,
    s_sym_tuser,
    s_sym_tlast,
    ld_slot_valid,
    sym_slot_ready,
    ld_slot,
    pow_beta_ready,
    sym_a_req,
    sym_a_pair,
    sym_u_valid,
    ant_u_ready,
    sym_u_rec,
    sym_u_release,
    sym_u_zero,
    sym_err,
    sym_skip,
    sym_skip_count,
    issue,
    issue_rel,
    slot_end,
    act,
    take,
    rec_valid,
    rec_tag,
    rel_sent,
    slot_pair,
    slot_erased,
    cq_ready,
    dq_push,
    cq_level,
    dq_level,
    in_pop,
    in_valid,
    hold_valid,
    hold_load
);

  `include "bz_pc_defs.vh"

  localparam integer REC_W = PC_UVEC_W + PC_F_W + 8 + 2 + 1 + 4 + 4 + 4;

  input logic clk;
  input logic rst_n;
  input logic s_sym_tvalid;
  input logic s_sym_tready;
  input logic [PC_AXIS_W-1:0] s_sym_tdata;
  input logic [PC_SYM_TUSER_W-1:0] s_sym_tuser;
  input logic s_sym_tlast;
  input logic ld_slot_valid;
  input logic sym_slot_ready;
  input logic [PC_SLOT_W-1:0] ld_slot;
  input logic [PC_NPAIR-1:0] pow_beta_ready;
  input logic sym_a_req;
  input logic sym_a_pair;
  input logic sym_u_valid;
  input logic ant_u_ready;
  input logic [REC_W-1:0] sym_u_rec;
  input logic sym_u_release;
  input logic sym_u_zero;
  input logic sym_err;
  input logic sym_skip;
  input logic [PC_BLK_W-1:0] sym_skip_count;
  input logic issue;
  input logic issue_rel;
  input logic slot_end;
  input logic act;
  input logic take;
  input logic rec_valid;
  input logic [PC_TAG_W-1:0] rec_tag;
  input logic rel_sent;
  input logic slot_pair;
  input logic slot_erased;
  input logic cq_ready;
  input logic dq_push;
  input logic [2:0] cq_level;
  input logic [2:0] dq_level;
  input logic in_pop;
  input logic in_valid;
  input logic hold_valid;
  input logic hold_load;

  logic [PC_TAG_W-1:0] take_tag_q;
  logic [PC_TAG_W-1:0] framer_tag_q;
  int unsigned takes_q;
  int unsigned releases_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_tag_q <= '0;
      framer_tag_q <= '0;
      takes_q    <= 0;
      releases_q <= 0;
    end else begin
      if (ld_slot_valid && sym_slot_ready) begin
        take_tag_q <= take_tag_q + 1'b1;
      end
      if (take) begin
        framer_tag_q <= framer_tag_q + 1'b1;
        takes_q <= takes_q + 1;
      end
      if (issue && issue_rel) begin
        releases_q <= releases_q + 1;
      end
    end
  end

  // Symbol stream
  // Unknown is allowed before the first edge of a reset that starts at time 0
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> s_sym_tready !== 1'b1);

  a_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sym_tvalid && !s_sym_tready |=> s_sym_tvalid &&
      $stable(
      {s_sym_tdata, s_sym_tuser, s_sym_tlast}
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_sym_tready, sym_slot_ready, sym_a_req, sym_u_valid, sym_err, sym_skip}
  ));

  // Slot records, taken one at a time and in tag order
  a_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_slot_valid && !sym_slot_ready |=> ld_slot_valid && $stable(
      ld_slot
  ));

  a_record_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sym_slot_ready == !rec_valid);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> rec_valid && !act);

  a_take_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_slot_valid && sym_slot_ready |-> ld_slot[PC_SLOT_TAG_LSB+:PC_TAG_W] == take_tag_q);

  a_framer_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> rec_tag == framer_tag_q);

  // One release per slot: at most one marker, and none missing at its end
  a_one_marker :
  assert property (@(posedge clk) disable iff (!rst_n) issue && issue_rel |-> act && !rel_sent);

  a_end_released :
  assert property (@(posedge clk) disable iff (!rst_n) slot_end |-> rel_sent || (issue && issue_rel));

  a_release_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      releases_q <= takes_q && releases_q + 1 >= takes_q);

  // Items at most one every eight cycles, on credit
  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> !issue [* 7]);

  a_issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> cq_ready);

  a_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dq_push |-> dq_level < 3'd4);

  a_fifo_pairing :
  assert property (@(posedge clk) disable iff (!rst_n) dq_level <= cq_level);

  // The framer takes exactly the beats that move, a first beat through its
  // register, and holds the stream while it waits
  a_take_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_sym_tvalid && s_sym_tready) == (hold_load || (in_pop && !hold_valid)));

  a_hold_closed :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !s_sym_tready);

  a_hold_pop :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && in_pop |=> !hold_valid);

  a_wait_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || in_pop || !s_sym_tready);

  // A buffer reads only of a loaded slot's pair with its beta ready
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !issue_rel && !slot_erased |-> pow_beta_ready[slot_pair]);

  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sym_a_req |-> pow_beta_ready[sym_a_pair]);

  // Records to the antennas unit
  a_u_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_u_valid && !ant_u_ready |=> sym_u_valid && $stable(
      sym_u_rec
  ));

  a_u_known :
  assert property (@(posedge clk) disable iff (!rst_n) sym_u_valid |-> !$isunknown(sym_u_rec));

  a_marker_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sym_u_valid && sym_u_release |-> sym_u_zero);

  // Counter events
  a_skip_amount :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_skip ? sym_skip_count != '0 && sym_skip_count <= PC_BLOCKS_MAX : sym_skip_count == '0);

endmodule

bind bz_pc_sym bz_pc_sym_chk u_bz_pc_sym_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_sym_tvalid(s_sym_tvalid),
    .s_sym_tready(s_sym_tready),
    .s_sym_tdata(s_sym_tdata),
    .s_sym_tuser(s_sym_tuser),
    .s_sym_tlast(s_sym_tlast),
    .ld_slot_valid(ld_slot_valid),
    .sym_slot_ready(sym_slot_ready),
    .ld_slot(ld_slot),
    .pow_beta_ready(pow_beta_ready),
    .sym_a_req(sym_a_req),
    .sym_a_pair(sym_a_pair),
    .sym_u_valid(sym_u_valid),
    .ant_u_ready(ant_u_ready),
    .sym_u_rec({
      sym_u,
      sym_u_f,
      sym_u_k,
      sym_u_ncode,
      sym_u_pair,
      sym_u_tag,
      sym_u_block,
      sym_u_zero,
      sym_u_erased_all,
      sym_u_erased_last,
      sym_u_release
    }),
    .sym_u_release(sym_u_release),
    .sym_u_zero(sym_u_zero),
    .sym_err(sym_err),
    .sym_skip(sym_skip),
    .sym_skip_count(sym_skip_count),
    .issue(sym_issue),
    .issue_rel(sym_issue_rel),
    .slot_end(sym_slot_end),
    .act(sym_act_q),
    .take(sym_take),
    .rec_valid(sym_rec_valid_q),
    .rec_tag(sym_rec_q[PC_SLOT_TAG_LSB+:PC_TAG_W]),
    .rel_sent(sym_rel_q),
    .slot_pair(sym_slot_pair),
    .slot_erased(sym_slot_erased),
    .cq_ready(sym_cq_ready),
    .dq_push(sym_dq_in_valid),
    .cq_level(sym_cq_level),
    .dq_level(sym_dq_level),
    .in_pop(sym_pop),
    .in_valid(sym_head_valid),
    .hold_valid(sym_hold_valid_q),
    .hold_load(sym_hold_load)
);
