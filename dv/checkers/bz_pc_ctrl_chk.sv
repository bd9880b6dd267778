// Assertions on the precoder control unit: APB, descriptor queue, status
// FIFO and overflow count, limit commit against the beta step. They are the
// simulation copies of the proofs in dv/formal/bz_pc_ctrl_fv.sv.
module bz_pc_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic ctl_desc_valid,
    input logic [41:0] ctl_desc,
    input logic [2:0] ctl_desc_level,
    input logic ld_desc_take,
    input logic ctrl_push_ok,
    input logic [41:0] ctrl_push_desc,
    input logic [3:0] ctrl_tag_q,
    input logic pow_beta_busy,
    input logic pow_stat_valid,
    input logic [34:0] pow_stat,
    input logic ctrl_stat_push,
    input logic ctrl_stat_pop,
    input logic ctrl_stat_drop,
    input logic [2:0] ctrl_stat_level_q,
    input logic [34:0] ctrl_stat_head,
    input logic [127:0] ctrl_cnt_value,
    input logic [7:0] ctrl_cnt_clear,
    input logic ctrl_commit_req,
    input logic ctrl_commit_held_q,
    input logic ctrl_commit_copy
);

  `include "bz_pc_defs.vh"
  `include "bz_pc_regs.vh"

  logic [PC_DESC_W-1:0] desc_shadow[$];
  logic [PC_ST_W-1:0] stat_shadow[$];
  wire [PC_CNT_W-1:0] ovf_count = ctrl_cnt_value[PC_CNT_STATUS_OVF*PC_CNT_W+:PC_CNT_W];
  wire ovf_clear = ctrl_cnt_clear[PC_CNT_STATUS_OVF];

  // Queue and status contents as pushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_shadow.delete();
      stat_shadow.delete();
    end else begin
      if (ctl_desc_valid && ld_desc_take && desc_shadow.size() != 0) begin
        void'(desc_shadow.pop_front());
      end
      if (ctrl_push_ok) begin
        desc_shadow.push_back(ctrl_push_desc);
      end
      if (ctrl_stat_pop && stat_shadow.size() != 0) begin
        void'(stat_shadow.pop_front());
      end
      if (ctrl_stat_push) begin
        stat_shadow.push_back(pow_stat);
      end
    end
  end

  // pready opens at the edge after the reset release
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // APB: ready one edge after the reset, errors only in an access cycle
  a_apb_ready :
  assert property (@(posedge clk) pready == live_q);
  a_apb_err_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // Descriptor queue: level, tags, order and contents
  a_q_level :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_desc_level <= PC_QDEPTH);
  a_q_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_desc_valid == (ctl_desc_level != 0));
  a_q_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ctl_desc_level == $past(ctl_desc_level) + $past(ctrl_push_ok) -
      $past(ctl_desc_valid && ld_desc_take));
  a_q_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ctrl_tag_q == $past(ctrl_tag_q) + $past(ctrl_push_ok));
  a_q_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_desc_valid && desc_shadow.size() != 0 |-> ctl_desc == desc_shadow[0]);
  a_q_head_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_desc_valid |-> ctl_desc[PC_DESC_TAG_LSB+:PC_TAG_W] == ctrl_tag_q - ctl_desc_level);
  a_q_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_desc_valid |-> ctl_desc[PC_DESC_NCODE_LSB+:PC_NCODE_W] <= PC_N256 &&
      ctl_desc[PC_DESC_BLOCKS_LSB+:PC_BLK_W] != 0 &&
      ctl_desc[PC_DESC_BLOCKS_LSB+:PC_BLK_W] <= PC_BLOCKS_MAX);

  // Status FIFO: level, order, and every push kept or counted
  a_s_level :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_stat_level_q <= PC_STAT_DEPTH);
  a_s_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ctrl_stat_level_q == $past(ctrl_stat_level_q) + $past(ctrl_stat_push) -
      $past(ctrl_stat_pop));
  a_s_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_stat_level_q != 0 && stat_shadow.size() != 0 |-> ctrl_stat_head == stat_shadow[0]);
  a_s_kept_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_stat_valid |-> ctrl_stat_push != ctrl_stat_drop);
  a_s_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_stat_drop |-> ctrl_stat_level_q == PC_STAT_DEPTH && !ctrl_stat_pop);
  a_s_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_stat_drop && !ovf_clear && ovf_count != '1 |=> ovf_count == $past(ovf_count) + 1'b1);

  // Limits: no copy while a beta step runs, a commit that meets one is held,
  // and a held commit is copied in the first cycle the step has ended
  a_l_no_copy_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pow_beta_busy |-> !ctrl_commit_copy);
  a_l_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_commit_req && pow_beta_busy |=> ctrl_commit_held_q);
  a_l_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_commit_held_q && !pow_beta_busy |-> ctrl_commit_copy ##1 !ctrl_commit_held_q);

endmodule

bind bz_pc_ctrl bz_pc_ctrl_chk u_bz_pc_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .ctl_desc_valid(ctl_desc_valid),
    .ctl_desc(ctl_desc),
    .ctl_desc_level(ctl_desc_level),
    .ld_desc_take(ld_desc_take),
    .ctrl_push_ok(ctrl_push_ok),
    .ctrl_push_desc(ctrl_push_desc),
    .ctrl_tag_q(ctrl_tag_q),
    .pow_beta_busy(pow_beta_busy),
    .pow_stat_valid(pow_stat_valid),
    .pow_stat(pow_stat),
    .ctrl_stat_push(ctrl_stat_push),
    .ctrl_stat_pop(ctrl_stat_pop),
    .ctrl_stat_drop(ctrl_stat_drop),
    .ctrl_stat_level_q(ctrl_stat_level_q),
    .ctrl_stat_head(ctrl_stat_head),
    .ctrl_cnt_value(ctrl_cnt_value),
    .ctrl_cnt_clear(ctrl_cnt_clear),
    .ctrl_commit_req(ctrl_commit_req),
    .ctrl_commit_held_q(ctrl_commit_held_q),
    .ctrl_commit_copy(ctrl_commit_copy)
);
