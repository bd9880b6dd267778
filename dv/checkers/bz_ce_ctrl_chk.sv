// Assertions on the estimator control unit's APB port, queues, counters and irq
module bz_ce_ctrl_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    prdata,
    pready,
    pslverr,
    irq,
    ctrl_desc_valid,
    ctrl_desc_rec,
    in_desc_pop,
    noise_stat_push,
    noise_stat_data,
    ctrl_stat_room,
    in_err_inc,
    dft_sat_inc,
    push_req,
    push_ok,
    push_reject,
    queue_full,
    queue_level,
    next_tag,
    stat_pop,
    stat_level,
    stat_head,
    cnt_clear,
    cnt_value,
    irq_set,
    irq_status,
    irq_enable
);

  `include "bz_ce_defs.vh"
  `include "bz_ce_regs.vh"

  localparam integer NCNT = 3 + CE_NUSR;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [CE_APB_ADDR_W-1:0] paddr;
  input logic [CE_APB_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic ctrl_desc_valid;
  input logic [CE_REC_W-1:0] ctrl_desc_rec;
  input logic in_desc_pop;
  input logic noise_stat_push;
  input logic [CE_STAT_W-1:0] noise_stat_data;
  input logic ctrl_stat_room;
  input logic [1:0] in_err_inc;
  input logic [CE_NUSR*CE_SAT_INC_W-1:0] dft_sat_inc;
  input logic push_req;
  input logic push_ok;
  input logic push_reject;
  input logic queue_full;
  input logic [CE_F_LEVEL_W-1:0] queue_level;
  input logic [CE_TAG_W-1:0] next_tag;
  input logic stat_pop;
  input logic [CE_F_LEVEL_W-1:0] stat_level;
  input logic [CE_STAT_W-1:0] stat_head;
  input logic [NCNT-1:0] cnt_clear;
  input logic [NCNT*CE_CNT_W-1:0] cnt_value;
  input logic [CE_IRQ_W-1:0] irq_set;
  input logic [CE_IRQ_W-1:0] irq_status;
  input logic [CE_IRQ_W-1:0] irq_enable;

  localparam logic [CE_CNT_W-1:0] CNT_MAX = '1;
  localparam logic [CE_CNT_W-1:0] CLEAR_MAX = CE_CNT_W'(CE_NUSR);
  localparam logic [CE_SAT_INC_W-1:0] SAT_MAX = CE_SAT_INC_W'(CE_NUSR);
  localparam logic [CE_F_LEVEL_W-1:0] QDEPTH = CE_F_LEVEL_W'(CE_QDEPTH);
  localparam logic [CE_F_LEVEL_W-1:0] SDEPTH = CE_F_LEVEL_W'(CE_STAT_DEPTH);

  logic access;
  logic [CE_TAG_W-1:0] head_tag_q;
  logic [CE_STAT_W-1:0] shadow[$];

  assign access = psel && penable && pready;

  // Tag of the queue head, counted from the pops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_tag_q <= '0;
    end else if (in_desc_pop && ctrl_desc_valid) begin
      head_tag_q <= head_tag_q + 1'b1;
    end
  end

  // Status entries in push order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (stat_pop && shadow.size() != 0) begin
        void'(shadow.pop_front());
      end
      if (noise_stat_push && (shadow.size() < CE_STAT_DEPTH || stat_pop)) begin
        shadow.push_back(noise_stat_data);
      end
    end
  end

  // pready opens at the edge after the reset release
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // APB response
  a_reset_pready :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // The registered outputs are checked from the second cycle of a reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq && !ctrl_desc_valid && ctrl_stat_room);

  a_pready_run :
  assert property (@(posedge clk) pready == live_q);

  a_pslverr_access :
  assert property (@(posedge clk) pslverr |-> access);

  a_unaligned_error :
  assert property (@(posedge clk) access && paddr[1:0] != 2'b00 |-> pslverr);

  a_read_only_write :
  assert property (@(posedge clk) access && pwrite &&
      (paddr == CE_R_ID || paddr == CE_R_QUEUE || paddr == CE_R_STATUS) |-> !pslverr);

  a_prdata_error :
  assert property (@(posedge clk) pslverr && !pwrite |-> prdata == '0);

  a_prdata_idle :
  assert property (@(posedge clk) !(psel && penable && !pwrite) |-> prdata == '0);

  a_status_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable && !pwrite && paddr == CE_R_STATUS && stat_level == '0 ##1
      access |-> prdata == '0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({pready, pslverr, prdata, irq, ctrl_desc_valid, ctrl_stat_room}));

  // Descriptor queue
  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_level <= QDEPTH && queue_full == (queue_level == QDEPTH) &&
      ctrl_desc_valid == (queue_level != '0));

  a_queue_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_tag - head_tag_q == CE_TAG_W'(queue_level));

  a_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_req && queue_full |-> push_reject && pslverr && !push_ok);

  a_reject_error :
  assert property (@(posedge clk) disable iff (!rst_n) push_reject |-> pslverr);

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> queue_level == $past(queue_level) + $past(push_ok) - $past(in_desc_pop));

  a_push_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> next_tag == $past(next_tag) + $past(push_ok));

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) in_desc_pop |-> ctrl_desc_valid);

  a_head_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_desc_valid |-> ctrl_desc_rec[CE_REC_TAG_LSB+:CE_TAG_W] == head_tag_q &&
      !ctrl_desc_rec[CE_REC_ERASED_BIT]);

  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_desc_valid && !in_desc_pop |=> ctrl_desc_valid && $stable(ctrl_desc_rec));

  // Status FIFO
  a_stat_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      noise_stat_push |-> ctrl_stat_room || stat_pop);

  a_stat_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_level <= SDEPTH && ctrl_stat_room == (stat_level != SDEPTH));

  a_stat_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) stat_pop |-> stat_level != '0);

  a_stat_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> stat_level == CE_F_LEVEL_W'(shadow.size()));

  a_stat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_level != '0 |-> shadow.size() != 0 && stat_head == shadow[0]);

  // Counters saturate, never wrap, and count after a clear
  genvar i;
  generate
    for (i = 0; i < NCNT; i++) begin : g_cnt
      a_cnt_hold_max :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cnt_clear[i] && cnt_value[i*CE_CNT_W+:CE_CNT_W] == CNT_MAX |=>
          cnt_value[i*CE_CNT_W+:CE_CNT_W] == CNT_MAX);

      a_cnt_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cnt_clear[i] |=> cnt_value[i*CE_CNT_W+:CE_CNT_W] >=
          $past(cnt_value[i*CE_CNT_W+:CE_CNT_W]));

      a_cnt_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          cnt_clear[i] |=> cnt_value[i*CE_CNT_W+:CE_CNT_W] <= CLEAR_MAX);
    end

    for (i = 0; i < CE_NUSR; i++) begin : g_sat
      a_sat_amount :
      assert property (@(posedge clk) disable iff (!rst_n)
          dft_sat_inc[i*CE_SAT_INC_W+:CE_SAT_INC_W] <= SAT_MAX);
    end
  endgenerate

  a_err_amount :
  assert property (@(posedge clk) disable iff (!rst_n) in_err_inc <= 2'd2);

  // Interrupt
  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_set != '0 |=> (irq_status & $past(irq_set)) == $past(irq_set));

  a_irq_status_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_status[CE_IRQ_STATUS] == (stat_level != '0));

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> irq == $past(|(irq_status & irq_enable)));

endmodule

bind bz_ce_ctrl bz_ce_ctrl_chk u_bz_ce_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .ctrl_desc_valid(ctrl_desc_valid),
    .ctrl_desc_rec(ctrl_desc_rec),
    .in_desc_pop(in_desc_pop),
    .noise_stat_push(noise_stat_push),
    .noise_stat_data(noise_stat_data),
    .ctrl_stat_room(ctrl_stat_room),
    .in_err_inc(in_err_inc),
    .dft_sat_inc(dft_sat_inc),
    .push_req(ctrl_push_req),
    .push_ok(ctrl_push_ok),
    .push_reject(ctrl_push_reject),
    .queue_full(ctrl_queue_full),
    .queue_level(ctrl_queue_level),
    .next_tag(ctrl_tag_q),
    .stat_pop(ctrl_stat_pop),
    .stat_level(ctrl_stat_level_q),
    .stat_head(ctrl_stat_head),
    .cnt_clear(ctrl_cnt_clear),
    .cnt_value(ctrl_cnt_value),
    .irq_set(ctrl_irq_set),
    .irq_status(ctrl_irq_status),
    .irq_enable(ctrl_irq_enable_q)
);
