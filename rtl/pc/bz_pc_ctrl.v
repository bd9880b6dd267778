// Control unit of the precoder: APB registers, the descriptor queue that
// hands slots to the loader, the pending and committed limit tables, the
// status FIFO, the event counters and irq. Every access completes in its
// first access cycle once pready has risen, one edge after the internal reset
// releases. The read data, the address check and every refusal are decided in
// the setup phase and leave from flops, so no APB input reaches prdata or
// pslverr in the access cycle.
module bz_pc_ctrl (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    ctl_desc_valid,
    ctl_desc,
    ctl_desc_level,
    ld_desc_take,
    pow_beta_busy,
    pow_limit_idx,
    ctl_limit,
    pow_stat_valid,
    pow_stat,
    ld_chn_err,
    sym_err,
    sym_skip,
    sym_skip_count,
    inv_clamp_count,
    ant_sat_count,
    ant_block_done
);

  `include "bz_pc_defs.vh"
  `include "bz_pc_regs.vh"

  localparam integer CTRL_QPTR_W = 2;
  localparam integer CTRL_CNT_IDX_W = 3;
  localparam integer CTRL_SKIP_W = 4;
  localparam integer CTRL_CLAMP_W = 4;
  localparam [PC_F_LEVEL_W-1:0] CTRL_STAT_FULL = PC_STAT_DEPTH[PC_F_LEVEL_W-1:0];
  localparam [PC_F_LEVEL_W-1:0] CTRL_QUEUE_FULL = PC_QDEPTH[PC_F_LEVEL_W-1:0];
  localparam [PC_BLK_W-1:0] CTRL_BLOCKS_MAX = PC_BLOCKS_MAX[PC_BLK_W-1:0];
  localparam [PC_LIMIT_W-1:0] CTRL_LIMIT_RESET = {PC_LIMIT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PC_APB_ADDR_W-1:0] paddr;
  input wire [PC_APB_DATA_W-1:0] pwdata;
  input wire [PC_APB_STRB_W-1:0] pstrb;
  input wire [PC_APB_PROT_W-1:0] pprot;
  output wire [PC_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Descriptor queue head
  output wire ctl_desc_valid;
  output wire [PC_DESC_W-1:0] ctl_desc;
  output wire [PC_F_LEVEL_W-1:0] ctl_desc_level;
  input wire ld_desc_take;

  // Committed limits for the beta step
  input wire pow_beta_busy;
  input wire [PC_ANT_IDX_W-1:0] pow_limit_idx;
  output reg [PC_LIMIT_W-1:0] ctl_limit;

  // Status entries
  input wire pow_stat_valid;
  input wire [PC_ST_W-1:0] pow_stat;

  // Events
  input wire ld_chn_err;
  input wire sym_err;
  input wire sym_skip;
  input wire [CTRL_SKIP_W-1:0] sym_skip_count;
  input wire [CTRL_CLAMP_W-1:0] inv_clamp_count;
  input wire [PC_CNT_AMOUNT_W-1:0] ant_sat_count;
  input wire ant_block_done;

  // Staging registers
  reg [PC_NCODE_W-1:0] ctrl_ncode_q;
  reg [PC_BLK_W-1:0] ctrl_blocks_q;
  reg [PC_MASK_W-1:0] ctrl_mask_q;
  reg [PC_ALPHA_W-1:0] ctrl_alpha_q;
  reg [PC_TAG_W-1:0] ctrl_tag_q;

  // Limit tables
  reg [PC_LIMIT_W-1:0] ctrl_pending_q[0:PC_NANT-1];
  reg [PC_LIMIT_W-1:0] ctrl_committed_q[0:PC_NANT-1];
  reg ctrl_commit_held_q;

  // Interrupt registers
  reg [PC_IRQ_W-1:0] ctrl_irq_sticky_q;
  reg [PC_IRQ_W-1:0] ctrl_irq_enable_q;
  reg ctrl_irq_q;

  // Status FIFO
  reg [PC_ST_W-1:0] ctrl_stat_mem_q[0:PC_STAT_DEPTH-1];
  reg [CTRL_QPTR_W-1:0] ctrl_stat_wr_q;
  reg [CTRL_QPTR_W-1:0] ctrl_stat_rd_q;
  reg [PC_F_LEVEL_W-1:0] ctrl_stat_level_q;

  // Decode
  reg ctrl_live_q;
  wire ctrl_access;
  wire ctrl_wr;
  wire ctrl_sel_id;
  wire ctrl_sel_size;
  wire ctrl_sel_alpha;
  wire ctrl_sel_push;
  wire ctrl_sel_queue;
  wire ctrl_sel_status;
  wire ctrl_sel_beta;
  wire ctrl_sel_pop;
  wire ctrl_sel_irq_status;
  wire ctrl_sel_irq_enable;
  wire ctrl_sel_commit;
  wire ctrl_sel_limit_state;
  wire ctrl_sel_limit;
  wire ctrl_sel_limit_cur;
  wire ctrl_sel_cnt;
  wire [CTRL_CNT_IDX_W-1:0] ctrl_cnt_idx;
  wire [PC_ANT_IDX_W-1:0] ctrl_limit_idx;
  wire ctrl_mapped;

  // Queue, limits, status and counter wiring
  wire ctrl_desc_bad;
  wire [PC_DESC_W-1:0] ctrl_push_desc;
  wire ctrl_push_req;
  wire ctrl_push_ok;
  wire ctrl_push_reject;
  wire ctrl_queue_room;
  wire ctrl_queue_full;
  wire ctrl_queue_full_next;
  wire ctrl_limit_req;
  wire ctrl_limit_zero;
  wire ctrl_limit_reject;
  wire ctrl_limit_write;
  wire ctrl_commit_req;
  wire ctrl_commit_copy;
  wire ctrl_reject;
  wire ctrl_stat_valid;
  wire ctrl_stat_room;
  wire ctrl_stat_pop;
  wire ctrl_stat_push;
  wire ctrl_stat_drop;
  wire [PC_ST_W-1:0] ctrl_stat_head;
  wire [PC_NCNT*PC_CNT_AMOUNT_W-1:0] ctrl_cnt_amount;
  wire [PC_NCNT-1:0] ctrl_cnt_sel;
  wire [PC_NCNT-1:0] ctrl_cnt_clear;
  wire [PC_NCNT*PC_CNT_W-1:0] ctrl_cnt_value;
  wire [PC_NCNT-1:0] ctrl_cnt_reached;
  wire [CTRL_SKIP_W-1:0] ctrl_skip_amount;
  wire [PC_IRQ_W-1:0] ctrl_irq_set;
  wire [PC_IRQ_W-1:0] ctrl_irq_clear;
  wire [PC_IRQ_W-1:0] ctrl_irq_status;

  // Setup-phase captures
  reg [PC_APB_DATA_W-1:0] ctrl_rd_data;
  reg [PC_APB_DATA_W-1:0] ctrl_rd_data_q;
  reg ctrl_err_q;
  reg ctrl_push_sel_q;
  reg ctrl_push_refused_q;
  reg ctrl_limit_zero_q;
  reg ctrl_pop_sel_q;
  reg ctrl_irq_status_sel_q;
  reg ctrl_commit_sel_q;
  reg ctrl_limit_sel_q;
  reg [PC_ANT_IDX_W-1:0] ctrl_limit_idx_q;
  reg [PC_NCNT-1:0] ctrl_cnt_sel_q;
  // verilator lint_off UNUSEDSIGNAL
  wire ctrl_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl_unused = ^{pstrb, pprot, pwdata[PC_APB_DATA_W-1:PC_ALPHA_W]};

  // pready comes from a flop that opens one edge after the reset release,
  // so no path runs from rst_n to a port. Accesses wait on the same flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_live_q <= 1'b0;
    end else begin
      ctrl_live_q <= 1'b1;
    end
  end

  // APB phases
  assign pready = ctrl_live_q;
  assign ctrl_access = psel && penable && ctrl_live_q;
  assign ctrl_wr = ctrl_access && pwrite;

  // Address decode
  assign ctrl_sel_id = (paddr == PC_R_ID);
  assign ctrl_sel_size = (paddr == PC_R_DESC_SIZE);
  assign ctrl_sel_alpha = (paddr == PC_R_DESC_ALPHA);
  assign ctrl_sel_push = (paddr == PC_R_DESC_PUSH);
  assign ctrl_sel_queue = (paddr == PC_R_QUEUE);
  assign ctrl_sel_status = (paddr == PC_R_STATUS);
  assign ctrl_sel_beta = (paddr == PC_R_STATUS_BETA);
  assign ctrl_sel_pop = (paddr == PC_R_STATUS_POP);
  assign ctrl_sel_irq_status = (paddr == PC_R_IRQ_STATUS);
  assign ctrl_sel_irq_enable = (paddr == PC_R_IRQ_ENABLE);
  assign ctrl_sel_commit = (paddr == PC_R_LIMIT_COMMIT);
  assign ctrl_sel_limit_state = (paddr == PC_R_LIMIT_STATE);
  assign ctrl_sel_limit = (paddr[PC_APB_ADDR_W-1:8] == PC_R_LIMIT0[PC_APB_ADDR_W-1:8]) &&
                          (paddr[1:0] == 2'b00);
  assign ctrl_sel_limit_cur = (paddr[PC_APB_ADDR_W-1:8] == PC_R_LIMIT_CUR0[PC_APB_ADDR_W-1:8]) &&
                              (paddr[1:0] == 2'b00);
  assign ctrl_limit_idx = paddr[2+:PC_ANT_IDX_W];

  // Counters sit at eight consecutive words from ERR_DESC
  assign ctrl_sel_cnt = (paddr[PC_APB_ADDR_W-1:5] == PC_R_ERR_DESC[PC_APB_ADDR_W-1:5]) &&
                        (paddr[4] == PC_R_ERR_DESC[4]) && (paddr[1:0] == 2'b00) ||
                        (paddr[PC_APB_ADDR_W-1:4] == PC_R_STATUS_OVF[PC_APB_ADDR_W-1:4]) &&
                        (paddr[1:0] == 2'b00);
  assign ctrl_cnt_idx = paddr[2+:CTRL_CNT_IDX_W] - PC_R_ERR_DESC[2+:CTRL_CNT_IDX_W];

  assign ctrl_mapped = ctrl_sel_id || ctrl_sel_size || ctrl_sel_alpha || ctrl_sel_push ||
                       ctrl_sel_queue || ctrl_sel_status || ctrl_sel_beta || ctrl_sel_pop ||
                       ctrl_sel_irq_status || ctrl_sel_irq_enable || ctrl_sel_commit ||
                       ctrl_sel_limit_state || ctrl_sel_limit || ctrl_sel_limit_cur ||
                       ctrl_sel_cnt;

  // Staging registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ncode_q <= {PC_NCODE_W{1'b0}};
      ctrl_blocks_q <= {PC_BLK_W{1'b0}};
      ctrl_mask_q <= {PC_MASK_W{1'b0}};
      ctrl_alpha_q <= {PC_ALPHA_W{1'b0}};
      ctrl_irq_enable_q <= {PC_IRQ_W{1'b0}};
    end else if (ctrl_wr) begin
      if (ctrl_sel_size) begin
        ctrl_ncode_q  <= pwdata[PC_F_SIZE_NCODE_LSB+:PC_NCODE_W];
        ctrl_blocks_q <= pwdata[PC_F_SIZE_BLOCKS_LSB+:PC_BLK_W];
        ctrl_mask_q   <= pwdata[PC_F_SIZE_MASK_LSB+:PC_MASK_W];
      end
      if (ctrl_sel_alpha) begin
        ctrl_alpha_q <= pwdata[PC_F_ALPHA_LSB+:PC_ALPHA_W];
      end
      if (ctrl_sel_irq_enable) begin
        ctrl_irq_enable_q <= pwdata[PC_IRQ_W-1:0];
      end
    end
  end

  assign ctrl_desc_bad = (ctrl_ncode_q > PC_N256) ||
                         (ctrl_blocks_q == {PC_BLK_W{1'b0}}) ||
                         (ctrl_blocks_q > CTRL_BLOCKS_MAX);

  // Descriptor queue. A push is decided in its setup phase. Only the push
  // adds to the queue, so the level in the access cycle is the setup level
  // less the loader's take in the setup cycle, and a take in the access cycle
  // itself never saves a push on a full queue.
  assign ctrl_push_req = ctrl_wr && ctrl_push_sel_q;
  assign ctrl_queue_full = !ctrl_queue_room;
  assign ctrl_queue_full_next = (ctl_desc_level == CTRL_QUEUE_FULL) && !ld_desc_take;
  assign ctrl_push_reject = ctrl_push_req && ctrl_push_refused_q;
  assign ctrl_push_ok = ctrl_push_req && !ctrl_push_reject;

  assign ctrl_push_desc[PC_DESC_TAG_LSB+:PC_TAG_W] = ctrl_tag_q;
  assign ctrl_push_desc[PC_DESC_NCODE_LSB+:PC_NCODE_W] = ctrl_ncode_q;
  assign ctrl_push_desc[PC_DESC_BLOCKS_LSB+:PC_BLK_W] = ctrl_blocks_q;
  assign ctrl_push_desc[PC_DESC_MASK_LSB+:PC_MASK_W] = ctrl_mask_q;
  assign ctrl_push_desc[PC_DESC_ALPHA_LSB+:PC_ALPHA_W] = ctrl_alpha_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_tag_q <= {PC_TAG_W{1'b0}};
    end else if (ctrl_push_ok) begin
      ctrl_tag_q <= ctrl_tag_q + 1'b1;
    end
  end

  bz_fifo #(
      .WIDTH (PC_DESC_W),
      .DEPTH (PC_QDEPTH),
      .ADDR_W(CTRL_QPTR_W)
  ) u_desc_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ctrl_push_ok),
      .fifo_in_ready (ctrl_queue_room),
      .fifo_in_data  (ctrl_push_desc),
      .fifo_out_valid(ctl_desc_valid),
      .fifo_out_ready(ld_desc_take),
      .fifo_out_data (ctl_desc),
      .fifo_level    (ctl_desc_level)
  );

  // Limit writes and the commit
  assign ctrl_limit_req = ctrl_wr && ctrl_limit_sel_q;
  assign ctrl_limit_zero = (pwdata[PC_LIMIT_W-1:0] == {PC_LIMIT_W{1'b0}});
  assign ctrl_limit_reject = ctrl_limit_req && ctrl_limit_zero_q;
  assign ctrl_limit_write = ctrl_limit_req && !ctrl_limit_zero_q;
  assign ctrl_reject = ctrl_push_reject || ctrl_limit_reject;

  // A commit that meets a running beta step, or the cycle one starts, waits
  // for its end, so a step never reads a table that changes under it
  assign ctrl_commit_req = ctrl_wr && ctrl_commit_sel_q;
  assign ctrl_commit_copy = (ctrl_commit_req || ctrl_commit_held_q) && !pow_beta_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_commit_held_q <= 1'b0;
    end else begin
      ctrl_commit_held_q <= (ctrl_commit_req || ctrl_commit_held_q) && pow_beta_busy;
    end
  end

  genvar i;
  generate
    for (i = 0; i < PC_NANT; i = i + 1) begin : g_limits
      wire ctrl_limit_hit;

      assign ctrl_limit_hit = ctrl_limit_write && (ctrl_limit_idx_q == i);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctrl_pending_q[i] <= CTRL_LIMIT_RESET;
        end else if (ctrl_limit_hit) begin
          ctrl_pending_q[i] <= pwdata[PC_LIMIT_W-1:0];
        end
      end

      // The copy takes a limit written in the same cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctrl_committed_q[i] <= CTRL_LIMIT_RESET;
        end else if (ctrl_commit_copy) begin
          ctrl_committed_q[i] <= ctrl_limit_hit ? pwdata[PC_LIMIT_W-1:0] : ctrl_pending_q[i];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_limit <= CTRL_LIMIT_RESET;
    end else begin
      ctl_limit <= ctrl_committed_q[pow_limit_idx];
    end
  end

  // Status FIFO. A full FIFO drops the entry and counts it, unless a pop in
  // the same cycle makes room.
  assign ctrl_stat_valid = (ctrl_stat_level_q != {PC_F_LEVEL_W{1'b0}});
  assign ctrl_stat_room = (ctrl_stat_level_q != CTRL_STAT_FULL);
  assign ctrl_stat_pop = ctrl_wr && ctrl_pop_sel_q && ctrl_stat_valid;
  assign ctrl_stat_push = pow_stat_valid && (ctrl_stat_room || ctrl_stat_pop);
  assign ctrl_stat_drop = pow_stat_valid && !ctrl_stat_push;
  assign ctrl_stat_head = ctrl_stat_mem_q[ctrl_stat_rd_q];

  always @(posedge clk) begin
    if (ctrl_stat_push) begin
      ctrl_stat_mem_q[ctrl_stat_wr_q] <= pow_stat;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_stat_wr_q <= {CTRL_QPTR_W{1'b0}};
      ctrl_stat_rd_q <= {CTRL_QPTR_W{1'b0}};
      ctrl_stat_level_q <= {PC_F_LEVEL_W{1'b0}};
    end else begin
      if (ctrl_stat_push) begin
        ctrl_stat_wr_q <= ctrl_stat_wr_q + 1'b1;
      end
      if (ctrl_stat_pop) begin
        ctrl_stat_rd_q <= ctrl_stat_rd_q + 1'b1;
      end
      if (ctrl_stat_push && !ctrl_stat_pop) begin
        ctrl_stat_level_q <= ctrl_stat_level_q + 1'b1;
      end else if (ctrl_stat_pop && !ctrl_stat_push) begin
        ctrl_stat_level_q <= ctrl_stat_level_q - 1'b1;
      end
    end
  end

  // Event counters
  assign ctrl_skip_amount = sym_skip ? sym_skip_count : {CTRL_SKIP_W{1'b0}};

  assign ctrl_cnt_amount[PC_CNT_ERR_DESC*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = {
    {(PC_CNT_AMOUNT_W - 1) {1'b0}}, ctrl_reject
  };
  assign ctrl_cnt_amount[PC_CNT_ERR_CHN*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = {
    {(PC_CNT_AMOUNT_W - 1) {1'b0}}, ld_chn_err
  };
  assign ctrl_cnt_amount[PC_CNT_ERR_SYM*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = {
    {(PC_CNT_AMOUNT_W - 1) {1'b0}}, sym_err
  };
  assign ctrl_cnt_amount[PC_CNT_BLK_SKIP*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = {
    {(PC_CNT_AMOUNT_W - CTRL_SKIP_W) {1'b0}}, ctrl_skip_amount
  };
  assign ctrl_cnt_amount[PC_CNT_STATUS_OVF*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = {
    {(PC_CNT_AMOUNT_W - 1) {1'b0}}, ctrl_stat_drop
  };
  assign ctrl_cnt_amount[PC_CNT_CLAMP*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = {
    {(PC_CNT_AMOUNT_W - CTRL_CLAMP_W) {1'b0}}, inv_clamp_count
  };
  assign ctrl_cnt_amount[PC_CNT_OUT_SAT*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = ant_sat_count;
  assign ctrl_cnt_amount[PC_CNT_BLOCKS_DONE*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W] = {
    {(PC_CNT_AMOUNT_W - 1) {1'b0}}, ant_block_done
  };

  generate
    for (i = 0; i < PC_NCNT; i = i + 1) begin : g_counters
      assign ctrl_cnt_sel[i]   = ctrl_sel_cnt && (ctrl_cnt_idx == i);
      assign ctrl_cnt_clear[i] = ctrl_wr && ctrl_cnt_sel_q[i];

      bz_ctrl_counter #(
          .CNT_W   (PC_CNT_W),
          .AMOUNT_W(PC_CNT_AMOUNT_W)
      ) u_counter (
          .clk        (clk),
          .rst_n      (rst_n),
          .cnt_clear  (ctrl_cnt_clear[i]),
          .cnt_amount (ctrl_cnt_amount[i*PC_CNT_AMOUNT_W+:PC_CNT_AMOUNT_W]),
          .cnt_value  (ctrl_cnt_value[i*PC_CNT_W+:PC_CNT_W]),
          .cnt_reached(ctrl_cnt_reached[i])
      );
    end
  endgenerate

  // Interrupt sources
  assign ctrl_irq_set[PC_IRQ_STATUS] = 1'b0;
  assign ctrl_irq_set[PC_IRQ_DESC_ERR] = ctrl_reject;
  assign ctrl_irq_set[PC_IRQ_CHN_ERR] = ld_chn_err;
  assign ctrl_irq_set[PC_IRQ_SYM_ERR] = sym_err || (|ctrl_skip_amount);
  assign ctrl_irq_set[PC_IRQ_STATUS_OVF] = ctrl_stat_drop;
  assign ctrl_irq_set[PC_IRQ_CLAMP] = |inv_clamp_count;
  assign ctrl_irq_set[PC_IRQ_OUT_SAT] = |ant_sat_count;
  assign ctrl_irq_set[PC_IRQ_CNT_SAT] = |ctrl_cnt_reached;

  // A set in the cycle of the W1C wins
  assign ctrl_irq_clear = (ctrl_wr && ctrl_irq_status_sel_q) ? pwdata[PC_IRQ_W-1:0] :
                                                             {PC_IRQ_W{1'b0}};

  // STATUS is not sticky: it shows the FIFO and ignores the W1C
  assign ctrl_irq_status = {ctrl_irq_sticky_q[PC_IRQ_W-1:PC_IRQ_STATUS+1], ctrl_stat_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_irq_sticky_q <= {PC_IRQ_W{1'b0}};
      ctrl_irq_q <= 1'b0;
    end else begin
      ctrl_irq_sticky_q <= (ctrl_irq_sticky_q & ~ctrl_irq_clear) | ctrl_irq_set;
      ctrl_irq_q <= |(ctrl_irq_status & ctrl_irq_enable_q);
    end
  end

  assign irq = ctrl_irq_q;

  // Read data
  always @(*) begin
    ctrl_rd_data = {PC_APB_DATA_W{1'b0}};
    if (ctrl_sel_id) begin
      ctrl_rd_data = PC_ID_VALUE;
    end
    if (ctrl_sel_size) begin
      ctrl_rd_data[PC_F_SIZE_NCODE_LSB+:PC_NCODE_W] = ctrl_ncode_q;
      ctrl_rd_data[PC_F_SIZE_BLOCKS_LSB+:PC_BLK_W] = ctrl_blocks_q;
      ctrl_rd_data[PC_F_SIZE_MASK_LSB+:PC_MASK_W] = ctrl_mask_q;
    end
    if (ctrl_sel_alpha) begin
      ctrl_rd_data[PC_F_ALPHA_LSB+:PC_ALPHA_W] = ctrl_alpha_q;
    end
    if (ctrl_sel_queue) begin
      ctrl_rd_data[PC_F_QUEUE_LEVEL_LSB+:PC_F_LEVEL_W] = ctl_desc_level;
      ctrl_rd_data[PC_F_QUEUE_TAG_LSB+:PC_TAG_W] = ctrl_tag_q;
      ctrl_rd_data[PC_F_QUEUE_FULL_BIT] = ctrl_queue_full;
    end
    if (ctrl_sel_status && ctrl_stat_valid) begin
      ctrl_rd_data[PC_F_STAT_ANT_LSB+:PC_ANT_IDX_W] = ctrl_stat_head[PC_ST_ANT_LSB+:PC_ANT_IDX_W];
      ctrl_rd_data[PC_F_STAT_TAG_LSB+:PC_TAG_W] = ctrl_stat_head[PC_ST_TAG_LSB+:PC_TAG_W];
      ctrl_rd_data[PC_F_STAT_ERASED_BIT] = ctrl_stat_head[PC_ST_ERASED_BIT];
      ctrl_rd_data[PC_F_STAT_LEVEL_LSB+:PC_F_LEVEL_W] = ctrl_stat_level_q;
      ctrl_rd_data[PC_F_STAT_VALID_BIT] = 1'b1;
    end
    if (ctrl_sel_beta && ctrl_stat_valid) begin
      ctrl_rd_data[PC_F_BETA_BM_LSB+:PC_BM_W] = ctrl_stat_head[PC_ST_BM_LSB+:PC_BM_W];
      ctrl_rd_data[PC_F_BETA_BE_LSB+:PC_BE_W] = ctrl_stat_head[PC_ST_BE_LSB+:PC_BE_W];
    end
    if (ctrl_sel_irq_status) begin
      ctrl_rd_data[PC_IRQ_W-1:0] = ctrl_irq_status;
    end
    if (ctrl_sel_irq_enable) begin
      ctrl_rd_data[PC_IRQ_W-1:0] = ctrl_irq_enable_q;
    end
    if (ctrl_sel_limit_state) begin
      ctrl_rd_data[PC_F_LIMIT_HELD_BIT] = ctrl_commit_held_q;
    end
    if (ctrl_sel_limit) begin
      ctrl_rd_data[PC_LIMIT_W-1:0] = ctrl_pending_q[ctrl_limit_idx];
    end
    if (ctrl_sel_limit_cur) begin
      ctrl_rd_data[PC_LIMIT_W-1:0] = ctrl_committed_q[ctrl_limit_idx];
    end
    if (ctrl_sel_cnt) begin
      ctrl_rd_data[PC_CNT_W-1:0] = ctrl_cnt_value[ctrl_cnt_idx*PC_CNT_W+:PC_CNT_W];
    end
  end

  // Take the read data, the error and the selects of the writes with side
  // effects at the end of the setup phase, and of any access cycle that waits
  // for pready. These flops need no reset, because every access follows a
  // cycle that loads them.
  always @(posedge clk) begin
    if (psel && !ctrl_access) begin
      ctrl_push_sel_q <= ctrl_sel_push;
      ctrl_push_refused_q <= ctrl_queue_full_next || ctrl_desc_bad;
      ctrl_limit_zero_q <= ctrl_limit_zero;
      ctrl_pop_sel_q <= ctrl_sel_pop;
      ctrl_irq_status_sel_q <= ctrl_sel_irq_status;
      ctrl_commit_sel_q <= ctrl_sel_commit;
      ctrl_limit_sel_q <= ctrl_sel_limit;
      ctrl_limit_idx_q <= ctrl_limit_idx;
      ctrl_cnt_sel_q <= ctrl_cnt_sel;
    end
  end

  // The response flops are loaded in every cycle and hold zero outside the
  // access that follows their setup phase, so pslverr stays low between
  // accesses without a reset.
  always @(posedge clk) begin
    if (psel && !ctrl_access) begin
      ctrl_rd_data_q <= pwrite ? {PC_APB_DATA_W{1'b0}} : ctrl_rd_data;
      ctrl_err_q <= !ctrl_mapped ||
                    pwrite && ctrl_sel_push && (ctrl_queue_full_next || ctrl_desc_bad) ||
                    pwrite && ctrl_sel_limit && ctrl_limit_zero;
    end else begin
      ctrl_rd_data_q <= {PC_APB_DATA_W{1'b0}};
      ctrl_err_q <= 1'b0;
    end
  end

  assign prdata  = ctrl_rd_data_q;
  assign pslverr = ctrl_err_q;

endmodule
