// Formal harness of the precoder control unit: descriptor queue, status FIFO
// with its overflow count, and the limit commit against the beta step
module bz_pc_ctrl_fv (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic ld_desc_take,
    input logic pow_beta_busy,
    input logic [5:0] pow_limit_idx,
    input logic pow_stat_valid,
    input logic [34:0] pow_stat,
    input logic ld_chn_err,
    input logic sym_err,
    input logic sym_skip,
    input logic [3:0] sym_skip_count,
    input logic [3:0] inv_clamp_count,
    input logic [4:0] ant_sat_count,
    input logic ant_block_done,
    input logic desc_arm,
    input logic stat_arm,
    input logic [5:0] limit_pick
);

  `include "bz_pc_defs.vh"
  `include "bz_pc_regs.vh"

  localparam logic [PC_F_LEVEL_W-1:0] QDEPTH = PC_F_LEVEL_W'(PC_QDEPTH);
  localparam logic [PC_F_LEVEL_W-1:0] SDEPTH = PC_F_LEVEL_W'(PC_STAT_DEPTH);

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic ctl_desc_valid;
  logic [PC_DESC_W-1:0] ctl_desc;
  logic [PC_F_LEVEL_W-1:0] ctl_desc_level;
  logic [PC_LIMIT_W-1:0] ctl_limit;

  bz_pc_ctrl dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(4'hf),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ctl_desc_valid(ctl_desc_valid),
      .ctl_desc(ctl_desc),
      .ctl_desc_level(ctl_desc_level),
      .ld_desc_take(ld_desc_take),
      .pow_beta_busy(pow_beta_busy),
      .pow_limit_idx(pow_limit_idx),
      .ctl_limit(ctl_limit),
      .pow_stat_valid(pow_stat_valid),
      .pow_stat(pow_stat),
      .ld_chn_err(ld_chn_err),
      .sym_err(sym_err),
      .sym_skip(sym_skip),
      .sym_skip_count(sym_skip_count),
      .inv_clamp_count(inv_clamp_count),
      .ant_sat_count(ant_sat_count),
      .ant_block_done(ant_block_done)
  );

  // Descriptor queue
  wire desc_push = dut.ctrl_push_ok;
  wire desc_pop = ctl_desc_valid && ld_desc_take;
  wire [PC_F_LEVEL_W-1:0] desc_level = ctl_desc_level;
  wire [PC_TAG_W-1:0] next_tag = dut.ctrl_tag_q;
  wire [PC_TAG_W-1:0] head_tag = ctl_desc[PC_DESC_TAG_LSB+:PC_TAG_W];

  // Status FIFO
  wire stat_push = dut.ctrl_stat_push;
  wire stat_pop = dut.ctrl_stat_pop;
  wire stat_drop = dut.ctrl_stat_drop;
  wire [PC_F_LEVEL_W-1:0] stat_level = dut.ctrl_stat_level_q;
  wire [PC_ST_W-1:0] stat_head = dut.ctrl_stat_head;
  wire [PC_CNT_W-1:0] ovf_count = dut.ctrl_cnt_value[PC_CNT_STATUS_OVF*PC_CNT_W+:PC_CNT_W];
  wire ovf_clear = dut.ctrl_cnt_clear[PC_CNT_STATUS_OVF];

  // Limits
  wire [PC_LIMIT_W-1:0] picked_cur = dut.ctrl_committed_q[limit_pick];
  wire [PC_LIMIT_W-1:0] picked_pending = dut.ctrl_pending_q[limit_pick];
  wire commit_held = dut.ctrl_commit_held_q;
  wire commit_req = dut.ctrl_commit_req;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // APB rules: an access phase follows a setup phase of the same transfer
  logic setup_q = 1'b0;
  logic [11:0] setup_addr_q;
  logic setup_write_q;
  logic [31:0] setup_data_q;

  always_ff @(posedge clk) begin
    setup_q <= psel && !penable;
    setup_addr_q <= paddr;
    setup_write_q <= pwrite;
    setup_data_q <= pwdata;
  end

  always_comb begin
    if (psel && penable) begin
      assume (setup_q && paddr == setup_addr_q && pwrite == setup_write_q &&
          pwdata == setup_data_q);
    end
  end

  // One table entry is watched for the whole run
  logic [5:0] limit_pick_q;
  always_ff @(posedge clk) limit_pick_q <= limit_pick;

  always_comb begin
    if (started) assume (limit_pick == limit_pick_q);
  end

  // Previous cycle
  logic past_ok = 1'b0;
  logic past_push;
  logic past_push_req;
  logic past_full;
  logic past_pop;
  logic past_stat_push;
  logic past_stat_pop;
  logic past_stat_drop;
  logic past_ovf_clear;
  logic past_busy;
  logic past_commit_req;
  logic past_held;
  logic [PC_F_LEVEL_W-1:0] past_level;
  logic [PC_F_LEVEL_W-1:0] past_stat_level;
  logic [PC_TAG_W-1:0] past_next_tag;
  logic [PC_CNT_W-1:0] past_ovf_count;
  logic [PC_LIMIT_W-1:0] past_picked_cur;
  logic [PC_LIMIT_W-1:0] past_picked_pending;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_push <= desc_push;
    past_push_req <= dut.ctrl_push_req;
    past_full <= dut.ctrl_queue_full;
    past_pop <= desc_pop;
    past_stat_push <= stat_push;
    past_stat_pop <= stat_pop;
    past_stat_drop <= stat_drop;
    past_ovf_clear <= ovf_clear;
    past_busy <= pow_beta_busy;
    past_commit_req <= commit_req;
    past_held <= commit_held;
    past_level <= desc_level;
    past_stat_level <= stat_level;
    past_next_tag <= next_tag;
    past_ovf_count <= ovf_count;
    past_picked_cur <= picked_cur;
    past_picked_pending <= picked_pending;
  end

  wire stepped = past_ok && rst_n;

  // Tracked descriptor: one accepted push, and how many entries are ahead of it
  logic desc_live = 1'b0;
  logic [PC_DESC_W-1:0] desc_rec;
  logic [PC_F_LEVEL_W-1:0] desc_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_live <= 1'b0;
    end else if (!desc_live) begin
      if (desc_arm && desc_push) begin
        desc_live  <= 1'b1;
        desc_rec   <= dut.ctrl_push_desc;
        desc_ahead <= desc_level - desc_pop;
      end
    end else if (desc_pop) begin
      if (desc_ahead == 0) begin
        desc_live <= 1'b0;
      end else begin
        desc_ahead <= desc_ahead - 1'b1;
      end
    end
  end

  // Tracked status entry, the same way
  logic stat_live = 1'b0;
  logic [PC_ST_W-1:0] stat_entry;
  logic [PC_F_LEVEL_W-1:0] stat_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_live <= 1'b0;
    end else if (!stat_live) begin
      if (stat_arm && stat_push) begin
        stat_live  <= 1'b1;
        stat_entry <= pow_stat;
        stat_ahead <= stat_level - stat_pop;
      end
    end else if (stat_pop) begin
      if (stat_ahead == 0) begin
        stat_live <= 1'b0;
      end else begin
        stat_ahead <= stat_ahead - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef PC_FV_QUEUE
      // Queue level, head and tags
      a_q_level: assert (desc_level <= QDEPTH);
      a_q_valid: assert (ctl_desc_valid == (desc_level != 0));
      a_q_full: assert (dut.ctrl_queue_full == (desc_level == QDEPTH));
      a_q_full_reject: assert (!(dut.ctrl_push_req && dut.ctrl_queue_full) || !desc_push);
      a_q_head_tag: assert (!ctl_desc_valid || head_tag == next_tag - desc_level);
      a_q_push_tag: assert (!desc_push ||
          dut.ctrl_push_desc[PC_DESC_TAG_LSB+:PC_TAG_W] == next_tag);
      a_q_head_blocks: assert (!ctl_desc_valid ||
          (ctl_desc[PC_DESC_BLOCKS_LSB+:PC_BLK_W] != 0 &&
           ctl_desc[PC_DESC_BLOCKS_LSB+:PC_BLK_W] <= PC_BLOCKS_MAX &&
           ctl_desc[PC_DESC_NCODE_LSB+:PC_NCODE_W] <= PC_N256));

      // The tracked descriptor leaves at its place in line, unchanged
      if (desc_live) begin
        a_q_track_inside: assert (desc_ahead < desc_level);
        if (desc_ahead == 0) begin
          a_q_track_data: assert (ctl_desc_valid && ctl_desc == desc_rec);
        end
      end
`endif
`ifdef PC_FV_STATUS
      // Status level and room, and a push is either kept or counted
      a_s_level: assert (stat_level <= SDEPTH);
      a_s_pop_valid: assert (!stat_pop || stat_level != 0);
      a_s_kept_or_dropped: assert (!pow_stat_valid || (stat_push != stat_drop));
      a_s_drop_full: assert (!stat_drop || (stat_level == SDEPTH && !stat_pop));

      // The tracked entry reaches the head at its place in line, unchanged
      if (stat_live) begin
        a_s_track_inside: assert (stat_ahead < stat_level);
        if (stat_ahead == 0) begin
          a_s_track_data: assert (stat_head == stat_entry);
        end
      end
`endif
    end
  end

  always_ff @(posedge clk) begin
    if (stepped) begin
`ifdef PC_FV_QUEUE
      a_q_level_step: assert (desc_level == past_level + past_push - past_pop);
      a_q_tag_step: assert (next_tag == past_next_tag + past_push);
      a_q_full_hold: assert (!(past_push_req && past_full) || next_tag == past_next_tag);
`endif
`ifdef PC_FV_STATUS
      a_s_level_step: assert (stat_level == past_stat_level + past_stat_push - past_stat_pop);
      // Every dropped entry moves the overflow counter, unless it is saturated
      // or cleared in that cycle
      a_s_drop_counted: assert (!past_stat_drop || past_ovf_clear ||
          past_ovf_count == '1 || ovf_count == past_ovf_count + 1'b1);
      a_s_no_phantom: assert (past_stat_drop || past_ovf_clear ||
          ovf_count == past_ovf_count);
`endif
`ifdef PC_FV_LIMIT
      // The committed table never changes while a beta step runs
      a_l_stable: assert (!past_busy || picked_cur == past_picked_cur);
      // A commit meeting a step is held, and a held commit copies once the
      // step has ended
      a_l_held: assert (!(past_commit_req && past_busy) || commit_held);
      a_l_release: assert (!(past_held && !past_busy) || !commit_held);
      a_l_copy: assert (!((past_commit_req || past_held) && !past_busy) ||
          picked_cur == picked_pending || dut.ctrl_limit_write);
`endif
    end
  end

endmodule
