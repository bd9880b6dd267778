// Assertions on the control unit's APB port, queue cursors, counters and irq
module bz_ctrl_chk (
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
    ctrl_ld_valid,
    ctrl_ld_desc,
    chan_ld_done,
    ctrl_in_valid,
    ctrl_in_desc,
    ctrl_in_erased,
    ctrl_in_plane,
    ctrl_in_gbuf,
    mf_in_done,
    seq_rt_done,
    seq_st_valid,
    seq_st_tag,
    dm_ev_sat,
    push_req,
    push_reject,
    full,
    level,
    tail,
    loader,
    ingress,
    retire,
    cnt_clear,
    cnt_value,
    irq_set,
    irq_status,
    irq_enable
);

  `include "bz_defs.vh"
  `include "bz_regs.vh"
  `include "bz_ctrl.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [CTRL_APB_ADDR_W-1:0] paddr;
  input logic [CTRL_APB_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic ctrl_ld_valid;
  input logic [BZ_DESC_W-1:0] ctrl_ld_desc;
  input logic chan_ld_done;
  input logic ctrl_in_valid;
  input logic [BZ_DESC_W-1:0] ctrl_in_desc;
  input logic ctrl_in_erased;
  input logic ctrl_in_plane;
  input logic [CTRL_GBUF_W-1:0] ctrl_in_gbuf;
  input logic mf_in_done;
  input logic seq_rt_done;
  input logic seq_st_valid;
  input logic [BZ_TAG_W-1:0] seq_st_tag;
  input logic [BZ_NUSR*BZ_SATCNT_W-1:0] dm_ev_sat;
  input logic push_req;
  input logic push_reject;
  input logic full;
  input logic [CTRL_QUEUE_LEVEL_W-1:0] level;
  input logic [BZ_TAG_W-1:0] tail;
  input logic [BZ_TAG_W-1:0] loader;
  input logic [BZ_TAG_W-1:0] ingress;
  input logic [BZ_TAG_W-1:0] retire;
  input logic [CTRL_NCNT-1:0] cnt_clear;
  input logic [CTRL_NCNT*BZ_CNT_W-1:0] cnt_value;
  input logic [BZ_IRQ_W-1:0] irq_set;
  input logic [BZ_IRQ_W-1:0] irq_status;
  input logic [BZ_IRQ_W-1:0] irq_enable;

  localparam logic [BZ_CNT_W-1:0] CNT_MAX = '1;
  localparam logic [BZ_TAG_W-1:0] DEPTH_TAG = BZ_TAG_W'(BZ_QDEPTH);
  localparam logic [CTRL_QUEUE_LEVEL_W-1:0] DEPTH_LEVEL = CTRL_QUEUE_LEVEL_W'(BZ_QDEPTH);
  localparam logic [BZ_CNT_W-1:0] CLEAR_MAX = BZ_CNT_W'(BZ_NUSR);
  localparam logic [BZ_SATCNT_W-1:0] SAT_MAX = BZ_SATCNT_W'(BZ_NUSR);

  logic [BZ_TAG_W-1:0] dist_tail;
  logic [BZ_TAG_W-1:0] dist_loader;
  logic [BZ_TAG_W-1:0] dist_ingress;
  logic [BZ_TAG_W-1:0] dist_status;

  assign dist_tail = tail - retire;
  assign dist_loader = loader - retire;
  assign dist_ingress = ingress - retire;
  assign dist_status = seq_st_tag - retire;

  // pready opens at the edge after the reset release
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // APB response
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !irq);

  a_pready_run :
  assert property (@(posedge clk) pready == live_q);

  a_pslverr_ready :
  assert property (@(posedge clk) pslverr |-> pready && psel && penable);

  a_unaligned_error :
  assert property (@(posedge clk) psel && penable && pready && paddr[1:0] != 2'b00 |-> pslverr);

  a_prdata_error :
  assert property (@(posedge clk) pslverr && !pwrite |-> prdata == '0);

  a_prdata_idle :
  assert property (@(posedge clk) !(psel && penable && !pwrite) |-> prdata == '0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({pready, pslverr, prdata, irq, ctrl_ld_valid, ctrl_in_valid}));

  // Queue cursors
  a_cursor_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dist_ingress <= dist_loader && dist_loader <= dist_tail && dist_tail <= DEPTH_TAG);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      level <= DEPTH_LEVEL && {1'b0, level} == dist_tail && full == (level == DEPTH_LEVEL));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_req && full |-> push_reject && pslverr ##1 tail == $past(tail));

  a_push_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_req && !push_reject |=> tail == $past(tail) + 1'b1);

  a_ld_desc_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ld_valid |-> ctrl_ld_desc[BZ_D_TAG_LSB+:BZ_TAG_W] == loader);

  a_in_desc_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_in_valid |-> ctrl_in_desc[BZ_D_TAG_LSB+:BZ_TAG_W] == ingress);

  a_ld_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ld_valid && !chan_ld_done |=> ctrl_ld_valid && $stable(ctrl_ld_desc));

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_in_valid && !mf_in_done |=> ctrl_in_valid &&
      $stable({ctrl_in_desc, ctrl_in_erased, ctrl_in_plane, ctrl_in_gbuf}));

  // Neighbours keep to the cursor protocol
  a_ld_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) chan_ld_done |-> ctrl_ld_valid);

  a_in_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mf_in_done |-> ctrl_in_valid);

  a_rt_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rt_done |-> retire != ingress);

  a_status_queued :
  assert property (@(posedge clk) disable iff (!rst_n) seq_st_valid |-> dist_status < dist_tail);

  // Counters saturate, never wrap, and count after a clear
  genvar i;
  generate
    for (i = 0; i < CTRL_NCNT; i++) begin : g_cnt
      a_cnt_hold_max :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cnt_clear[i] && cnt_value[i*BZ_CNT_W+:BZ_CNT_W] == CNT_MAX |=>
          cnt_value[i*BZ_CNT_W+:BZ_CNT_W] == CNT_MAX);

      a_cnt_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cnt_clear[i] |=> cnt_value[i*BZ_CNT_W+:BZ_CNT_W] >=
          $past(cnt_value[i*BZ_CNT_W+:BZ_CNT_W]));

      a_cnt_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          cnt_clear[i] |=> cnt_value[i*BZ_CNT_W+:BZ_CNT_W] <= CLEAR_MAX);
    end

    for (i = 0; i < BZ_NUSR; i++) begin : g_sat
      a_sat_amount :
      assert property (@(posedge clk) disable iff (!rst_n)
          dm_ev_sat[i*BZ_SATCNT_W+:BZ_SATCNT_W] <= SAT_MAX);
    end
  endgenerate

  // Interrupt
  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_set != '0 |=> (irq_status & $past(irq_set)) == $past(irq_set));

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status & irq_enable)));

endmodule

bind bz_ctrl bz_ctrl_chk u_bz_ctrl_chk (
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
    .ctrl_ld_valid(ctrl_ld_valid),
    .ctrl_ld_desc(ctrl_ld_desc),
    .chan_ld_done(chan_ld_done),
    .ctrl_in_valid(ctrl_in_valid),
    .ctrl_in_desc(ctrl_in_desc),
    .ctrl_in_erased(ctrl_in_erased),
    .ctrl_in_plane(ctrl_in_plane),
    .ctrl_in_gbuf(ctrl_in_gbuf),
    .mf_in_done(mf_in_done),
    .seq_rt_done(seq_rt_done),
    .seq_st_valid(seq_st_valid),
    .seq_st_tag(seq_st_tag),
    .dm_ev_sat(dm_ev_sat),
    .push_req(ctrl_push_req),
    .push_reject(ctrl_push_reject),
    .full(ctrl_full),
    .level(ctrl_level),
    .tail(ctrl_tail_tag),
    .loader(u_queue.ctrl_loader_q),
    .ingress(u_queue.ctrl_ingress_q),
    .retire(ctrl_retire_tag),
    .cnt_clear(ctrl_cnt_clear),
    .cnt_value(ctrl_cnt_value),
    .irq_set(ctrl_irq_set),
    .irq_status(ctrl_irq_status_q),
    .irq_enable(ctrl_irq_enable_q)
);
