// Formal harness of the estimator control unit's descriptor queue and status FIFO
module bz_ce_ctrl_fv (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic in_desc_pop,
    input logic noise_stat_push,
    input logic [20:0] noise_stat_data,
    input logic [1:0] in_err_inc,
    input logic [31:0] dft_sat_inc,
    input logic out_slot_done,
    input logic desc_arm,
    input logic stat_arm
);

  `include "bz_ce_defs.vh"
  `include "bz_ce_regs.vh"

  localparam logic [CE_F_LEVEL_W-1:0] QDEPTH = CE_F_LEVEL_W'(CE_QDEPTH);
  localparam logic [CE_F_LEVEL_W-1:0] SDEPTH = CE_F_LEVEL_W'(CE_STAT_DEPTH);

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic ctrl_desc_valid;
  logic [CE_REC_W-1:0] ctrl_desc_rec;
  logic ctrl_stat_room;

  // Every input is free but the pushes of the noise unit, below
  bz_ce_ctrl dut (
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
      .ctrl_desc_valid(ctrl_desc_valid),
      .ctrl_desc_rec(ctrl_desc_rec),
      .in_desc_pop(in_desc_pop),
      .noise_stat_push(noise_stat_push),
      .noise_stat_data(noise_stat_data),
      .ctrl_stat_room(ctrl_stat_room),
      .in_err_inc(in_err_inc),
      .dft_sat_inc(dft_sat_inc),
      .out_slot_done(out_slot_done)
  );

  // Descriptor queue
  wire desc_push = dut.ctrl_push_ok;
  wire desc_pop = ctrl_desc_valid && in_desc_pop;
  wire [CE_F_LEVEL_W-1:0] desc_level = dut.ctrl_queue_level;
  wire [CE_TAG_W-1:0] next_tag = dut.ctrl_tag_q;
  wire [CE_TAG_W-1:0] head_tag = ctrl_desc_rec[CE_REC_TAG_LSB+:CE_TAG_W];

  // Status FIFO
  wire stat_push = dut.ctrl_stat_push;
  wire stat_pop = dut.ctrl_stat_pop;
  wire [CE_F_LEVEL_W-1:0] stat_level = dut.ctrl_stat_level_q;
  wire [CE_STAT_W-1:0] stat_head = dut.ctrl_stat_head;
  wire [CE_APB_DATA_W-1:0] rd_data = dut.ctrl_rd_data;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Noise unit rule: it pushes only while the FIFO has room or is being popped
  always_comb begin
    if (rst_n) assume (!noise_stat_push || ctrl_stat_room || stat_pop);
  end

`ifdef CE_FV_RANGE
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

  // Field limits of an accepted descriptor
  wire [1:0] head_ncode = ctrl_desc_rec[CE_REC_NCODE_LSB+:2];
  wire [CE_L_W-1:0] head_len = ctrl_desc_rec[CE_REC_L_LSB+:CE_L_W];
  wire [CE_M_W-1:0] head_m = ctrl_desc_rec[CE_REC_M_LSB+:CE_M_W];
  wire [CE_Q_W-1:0] head_root = ctrl_desc_rec[CE_REC_Q_LSB+:CE_Q_W];
  wire [8:0] head_quarter = 9'd16 << head_ncode;
  wire [9:0] head_root_lim = 10'd128 << head_ncode;
  wire [8:0] head_len_max = 9'd12 << head_ncode;
`endif

  // Previous cycle
  logic past_ok = 1'b0;
  logic past_push;
  logic past_push_req;
  logic past_full;
  logic past_pop;
  logic past_stat_push;
  logic past_stat_pop;
  logic [CE_F_LEVEL_W-1:0] past_level;
  logic [CE_F_LEVEL_W-1:0] past_stat_level;
  logic [CE_TAG_W-1:0] past_next_tag;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_push <= desc_push;
    past_push_req <= dut.ctrl_push_req;
    past_full <= dut.ctrl_queue_full;
    past_pop <= desc_pop;
    past_stat_push <= stat_push;
    past_stat_pop <= stat_pop;
    past_level <= desc_level;
    past_stat_level <= stat_level;
    past_next_tag <= next_tag;
  end

  wire stepped = past_ok && rst_n;

  // Tracked descriptor: one accepted push, and how many entries are ahead of it
  logic desc_live = 1'b0;
  logic [CE_REC_W-1:0] desc_rec;
  logic [CE_F_LEVEL_W-1:0] desc_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_live <= 1'b0;
    end else if (!desc_live) begin
      if (desc_arm && desc_push) begin
        desc_live  <= 1'b1;
        desc_rec   <= dut.ctrl_push_rec;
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
  logic [CE_STAT_W-1:0] stat_entry;
  logic [CE_F_LEVEL_W-1:0] stat_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_live <= 1'b0;
    end else if (!stat_live) begin
      if (stat_arm && stat_push) begin
        stat_live  <= 1'b1;
        stat_entry <= noise_stat_data;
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
`ifdef CE_FV_QUEUE
      // Queue level, head and tags
      a_q_level: assert (desc_level <= QDEPTH);
      a_q_valid: assert (ctrl_desc_valid == (desc_level != 0));
      a_q_full: assert (dut.ctrl_queue_full == (desc_level == QDEPTH));
      a_q_full_reject: assert (!(dut.ctrl_push_req && dut.ctrl_queue_full) || !desc_push);
      a_q_head_tag: assert (!ctrl_desc_valid || head_tag == next_tag - desc_level);
      a_q_head_live: assert (!ctrl_desc_valid || !ctrl_desc_rec[CE_REC_ERASED_BIT]);
      a_q_push_tag: assert (!desc_push ||
          dut.ctrl_push_rec[CE_REC_TAG_LSB+:CE_TAG_W] == next_tag);

      // The tracked descriptor leaves at its place in line, unchanged
      if (desc_live) begin
        a_q_track_inside: assert (desc_ahead < desc_level);
        if (desc_ahead == 0) begin
          a_q_track_data: assert (ctrl_desc_valid && ctrl_desc_rec == desc_rec);
        end
      end
`endif
`ifdef CE_FV_RANGE
      // Every queued descriptor passed the range checks
      if (ctrl_desc_valid) begin
        a_q_head_range: assert (head_ncode <= CE_N256 && head_len != 0 &&
            9'(head_len) <= head_len_max && head_m <= CE_M_MAX &&
            9'(head_len) + (9'd1 << head_m) <= head_quarter && head_root[0] &&
            10'(head_root) < head_root_lim);
      end
`endif
`ifdef CE_FV_STATUS
      // Status level, room and the STATUS register
      a_s_level: assert (stat_level <= SDEPTH);
      a_s_room: assert (ctrl_stat_room == (stat_level != SDEPTH));
      a_s_pop_valid: assert (!stat_pop || stat_level != 0);
      a_s_no_drop: assert (!noise_stat_push || stat_push);
      if (paddr == CE_R_STATUS) begin
        if (stat_level == 0) begin
          a_s_read_empty: assert (rd_data == '0);
        end else begin
          a_s_read_head: assert (rd_data[CE_F_STAT_VALID_BIT] &&
              rd_data[CE_F_STAT_LEVEL_LSB+:CE_F_LEVEL_W] == stat_level &&
              rd_data[CE_F_STAT_ERASED_BIT] == stat_head[CE_STAT_W-1] &&
              rd_data[CE_F_STAT_TAG_LSB+:CE_TAG_W] == stat_head[CE_NV_W+:CE_TAG_W] &&
              rd_data[CE_F_STAT_NV_LSB+:CE_NV_W] == stat_head[CE_NV_W-1:0]);
        end
      end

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
`ifdef CE_FV_QUEUE
      a_q_level_step: assert (desc_level == past_level + past_push - past_pop);
      a_q_tag_step: assert (next_tag == past_next_tag + past_push);
      a_q_full_hold: assert (!(past_push_req && past_full) || next_tag == past_next_tag);
`endif
`ifdef CE_FV_STATUS
      a_s_level_step: assert (stat_level == past_stat_level + past_stat_push - past_stat_pop);
`endif
    end
  end

endmodule
