// Control unit of the estimator: APB registers, the descriptor queue that hands
// slot records to the ingress, the status FIFO, the event counters and irq.
// As in the detector's control unit, every access completes in its first access
// cycle once pready has risen, one edge after the internal reset releases. The
// read data, the address check and the push refusal are decided in the setup
// phase and leave from flops, so no APB input reaches prdata or pslverr in the
// access cycle.
module bz_ce_ctrl (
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
    ctrl_desc_valid,
    ctrl_desc_rec,
    in_desc_pop,
    noise_stat_push,
    noise_stat_data,
    ctrl_stat_room,
    in_err_inc,
    dft_sat_inc,
    out_slot_done
);

  `include "bz_ce_defs.vh"
  `include "bz_ce_regs.vh"

  localparam integer CTRL_NCODE_W = CE_REC_TAG_LSB - CE_REC_NCODE_LSB;
  localparam integer CTRL_CNT_ERR_DESC = 0;
  localparam integer CTRL_CNT_ERR_PIL = 1;
  localparam integer CTRL_CNT_SLOTS_DONE = 2;
  localparam integer CTRL_CNT_EST_SAT = 3;
  localparam integer CTRL_NCNT = CTRL_CNT_EST_SAT + CE_NUSR;
  localparam integer CTRL_CNT_IDX_W = 4;
  localparam integer CTRL_QPTR_W = 2;
  localparam integer CTRL_ERR_INC_W = 2;
  localparam integer CTRL_SIZE_W = 8;
  localparam integer CTRL_ROOT_LIM_W = CE_Q_W + 1;
  localparam integer CTRL_QUARTER_INT = CE_NMAX / CE_NWIN;
  localparam integer CTRL_ROOT_LIM_INT = 2 * CE_NMAX;
  localparam [CE_F_LEVEL_W-1:0] CTRL_STAT_FULL = CE_STAT_DEPTH[CE_F_LEVEL_W-1:0];
  localparam [CTRL_SIZE_W-1:0] CTRL_QUARTER_MAX = CTRL_QUARTER_INT[CTRL_SIZE_W-1:0];
  localparam [CTRL_SIZE_W-1:0] CTRL_TAPS_MAX = CE_L_MAX[CTRL_SIZE_W-1:0];
  localparam [CTRL_ROOT_LIM_W-1:0] CTRL_ROOT_LIM_MAX = CTRL_ROOT_LIM_INT[CTRL_ROOT_LIM_W-1:0];
  localparam [CE_M_W-1:0] CTRL_M_MAX = CE_M_MAX[CE_M_W-1:0];

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [CE_APB_ADDR_W-1:0] paddr;
  input wire [CE_APB_DATA_W-1:0] pwdata;
  input wire [CE_APB_STRB_W-1:0] pstrb;
  input wire [CE_APB_PROT_W-1:0] pprot;
  output wire [CE_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Descriptor queue head
  output wire ctrl_desc_valid;
  output wire [CE_REC_W-1:0] ctrl_desc_rec;
  input wire in_desc_pop;

  // Status FIFO
  input wire noise_stat_push;
  input wire [CE_STAT_W-1:0] noise_stat_data;
  output wire ctrl_stat_room;

  // Events
  input wire [CTRL_ERR_INC_W-1:0] in_err_inc;
  input wire [CE_NUSR*CE_SAT_INC_W-1:0] dft_sat_inc;
  input wire out_slot_done;

  // Staging registers
  reg [CTRL_NCODE_W-1:0] ctrl_ncode_q;
  reg [CE_MASK_W-1:0] ctrl_mask_q;
  reg [CE_Q_W-1:0] ctrl_root_q;
  reg [CE_L_W-1:0] ctrl_taps_q;
  reg [CE_M_W-1:0] ctrl_noise_exp_q;
  reg [CE_T_W-1:0] ctrl_thresh_q;
  reg [CE_TAG_W-1:0] ctrl_tag_q;

  // Interrupt registers
  reg [CE_IRQ_W-1:0] ctrl_irq_sticky_q;
  reg [CE_IRQ_W-1:0] ctrl_irq_enable_q;
  reg ctrl_irq_q;

  // Status FIFO
  reg [CE_STAT_W-1:0] ctrl_stat_mem_q[0:CE_STAT_DEPTH-1];
  reg [CTRL_QPTR_W-1:0] ctrl_stat_wr_q;
  reg [CTRL_QPTR_W-1:0] ctrl_stat_rd_q;
  reg [CE_F_LEVEL_W-1:0] ctrl_stat_level_q;

  // Decode
  reg ctrl_live_q;
  wire ctrl_access;
  wire ctrl_wr;
  wire ctrl_sel_id;
  wire ctrl_sel_size;
  wire ctrl_sel_root;
  wire ctrl_sel_win;
  wire ctrl_sel_push;
  wire ctrl_sel_queue;
  wire ctrl_sel_status;
  wire ctrl_sel_pop;
  wire ctrl_sel_irq_status;
  wire ctrl_sel_irq_enable;
  reg ctrl_sel_cnt;
  reg [CTRL_CNT_IDX_W-1:0] ctrl_cnt_idx;
  wire ctrl_mapped;

  // Range checks
  reg [CTRL_SIZE_W-1:0] ctrl_taps_max;
  reg [CTRL_SIZE_W-1:0] ctrl_quarter;
  reg [CTRL_ROOT_LIM_W-1:0] ctrl_root_lim;
  wire [CTRL_SIZE_W-1:0] ctrl_noise_taps;
  wire [CTRL_SIZE_W-1:0] ctrl_span;
  wire ctrl_desc_bad;

  // Queue, status and counter wiring
  wire [CE_REC_W-1:0] ctrl_push_rec;
  wire ctrl_push_req;
  wire ctrl_push_ok;
  wire ctrl_push_reject;
  wire ctrl_queue_room;
  wire ctrl_queue_full;
  wire ctrl_queue_full_next;
  wire [CE_F_LEVEL_W-1:0] ctrl_queue_level;
  wire ctrl_stat_valid;
  wire ctrl_stat_pop;
  wire ctrl_stat_push;
  wire [CE_STAT_W-1:0] ctrl_stat_head;
  wire [CTRL_NCNT*CE_SAT_INC_W-1:0] ctrl_cnt_amount;
  wire [CTRL_NCNT-1:0] ctrl_cnt_sel;
  wire [CTRL_NCNT-1:0] ctrl_cnt_clear;
  wire [CTRL_NCNT*CE_CNT_W-1:0] ctrl_cnt_value;
  wire [CTRL_NCNT-1:0] ctrl_cnt_reached;
  wire [(1<<CTRL_CNT_IDX_W)*CE_CNT_W-1:0] ctrl_cnt_read;
  wire [CE_IRQ_W-1:0] ctrl_irq_set;
  wire [CE_IRQ_W-1:0] ctrl_irq_clear;
  wire [CE_IRQ_W-1:0] ctrl_irq_status;

  // Setup-phase captures
  reg [CE_APB_DATA_W-1:0] ctrl_rd_data;
  reg [CE_APB_DATA_W-1:0] ctrl_rd_data_q;
  reg ctrl_err_q;
  reg ctrl_push_sel_q;
  reg ctrl_push_refused_q;
  reg ctrl_pop_sel_q;
  reg ctrl_irq_status_sel_q;
  reg [CTRL_NCNT-1:0] ctrl_cnt_sel_q;
  // verilator lint_off UNUSEDSIGNAL
  wire ctrl_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl_unused = ^{pstrb, pprot, pwdata};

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
  assign ctrl_sel_id = (paddr == CE_R_ID);
  assign ctrl_sel_size = (paddr == CE_R_DESC_SIZE);
  assign ctrl_sel_root = (paddr == CE_R_DESC_ROOT);
  assign ctrl_sel_win = (paddr == CE_R_DESC_WIN);
  assign ctrl_sel_push = (paddr == CE_R_DESC_PUSH);
  assign ctrl_sel_queue = (paddr == CE_R_QUEUE);
  assign ctrl_sel_status = (paddr == CE_R_STATUS);
  assign ctrl_sel_pop = (paddr == CE_R_STATUS_POP);
  assign ctrl_sel_irq_status = (paddr == CE_R_IRQ_STATUS);
  assign ctrl_sel_irq_enable = (paddr == CE_R_IRQ_ENABLE);

  // Counter index
  always @(*) begin
    ctrl_sel_cnt = (paddr[1:0] == 2'b00);
    ctrl_cnt_idx = {CTRL_CNT_IDX_W{1'b0}};
    if (paddr[CE_APB_ADDR_W-1:4] == CE_R_ERR_DESC[CE_APB_ADDR_W-1:4] && paddr[3:2] != 2'b11) begin
      ctrl_cnt_idx = CTRL_CNT_ERR_DESC[CTRL_CNT_IDX_W-1:0] + {2'b00, paddr[3:2]};
    end else if (paddr[CE_APB_ADDR_W-1:5] == CE_R_EST_SAT0[CE_APB_ADDR_W-1:5]) begin
      ctrl_cnt_idx = CTRL_CNT_EST_SAT[CTRL_CNT_IDX_W-1:0] + {1'b0, paddr[4:2]};
    end else begin
      ctrl_sel_cnt = 1'b0;
    end
  end

  assign ctrl_mapped = ctrl_sel_id || ctrl_sel_size || ctrl_sel_root || ctrl_sel_win ||
                       ctrl_sel_push || ctrl_sel_queue || ctrl_sel_status || ctrl_sel_pop ||
                       ctrl_sel_irq_status || ctrl_sel_irq_enable || ctrl_sel_cnt;

  // Staging registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ncode_q <= {CTRL_NCODE_W{1'b0}};
      ctrl_mask_q <= {CE_MASK_W{1'b0}};
      ctrl_root_q <= {CE_Q_W{1'b0}};
      ctrl_taps_q <= {CE_L_W{1'b0}};
      ctrl_noise_exp_q <= {CE_M_W{1'b0}};
      ctrl_thresh_q <= {CE_T_W{1'b0}};
      ctrl_irq_enable_q <= {CE_IRQ_W{1'b0}};
    end else if (ctrl_wr) begin
      if (ctrl_sel_size) begin
        ctrl_ncode_q <= pwdata[CE_F_SIZE_NCODE_LSB+:CTRL_NCODE_W];
        ctrl_mask_q  <= pwdata[CE_F_SIZE_MASK_LSB+:CE_MASK_W];
      end
      if (ctrl_sel_root) begin
        ctrl_root_q <= pwdata[CE_F_ROOT_Q_LSB+:CE_Q_W];
      end
      if (ctrl_sel_win) begin
        ctrl_taps_q <= pwdata[CE_F_WIN_L_LSB+:CE_L_W];
        ctrl_noise_exp_q <= pwdata[CE_F_WIN_M_LSB+:CE_M_W];
        ctrl_thresh_q <= pwdata[CE_F_WIN_T_LSB+:CE_T_W];
      end
      if (ctrl_sel_irq_enable) begin
        ctrl_irq_enable_q <= pwdata[CE_IRQ_W-1:0];
      end
    end
  end

  // Field range checks
  always @(*) begin
    case (ctrl_ncode_q)
      CE_N64: begin
        ctrl_taps_max = CTRL_TAPS_MAX >> (CE_N256 - CE_N64);
        ctrl_quarter  = CTRL_QUARTER_MAX >> (CE_N256 - CE_N64);
        ctrl_root_lim = CTRL_ROOT_LIM_MAX >> (CE_N256 - CE_N64);
      end
      CE_N128: begin
        ctrl_taps_max = CTRL_TAPS_MAX >> (CE_N256 - CE_N128);
        ctrl_quarter  = CTRL_QUARTER_MAX >> (CE_N256 - CE_N128);
        ctrl_root_lim = CTRL_ROOT_LIM_MAX >> (CE_N256 - CE_N128);
      end
      default: begin
        ctrl_taps_max = CTRL_TAPS_MAX;
        ctrl_quarter  = CTRL_QUARTER_MAX;
        ctrl_root_lim = CTRL_ROOT_LIM_MAX;
      end
    endcase
  end

  assign ctrl_noise_taps = {{(CTRL_SIZE_W - 1) {1'b0}}, 1'b1} << ctrl_noise_exp_q;
  assign ctrl_span = {{(CTRL_SIZE_W - CE_L_W) {1'b0}}, ctrl_taps_q} + ctrl_noise_taps;
  assign ctrl_desc_bad = (ctrl_ncode_q > CE_N256) ||
                         (ctrl_taps_q == {CE_L_W{1'b0}}) ||
                         ({{(CTRL_SIZE_W - CE_L_W) {1'b0}}, ctrl_taps_q} > ctrl_taps_max) ||
                         (ctrl_noise_exp_q > CTRL_M_MAX) ||
                         (ctrl_span > ctrl_quarter) ||
                         !ctrl_root_q[0] ||
                         ({1'b0, ctrl_root_q} >= ctrl_root_lim);

  // Descriptor queue. A push is decided in its setup phase. Only the push
  // adds to the queue, so the level in the access cycle is the setup level
  // less the ingress's take in the setup cycle, and a take in the access cycle
  // itself never saves a push on a full queue. The live full flag is kept in
  // the refusal as well, so an access without its setup phase cannot overfill
  // the queue.
  assign ctrl_push_req = ctrl_wr && ctrl_push_sel_q;
  assign ctrl_queue_full = !ctrl_queue_room;
  assign ctrl_queue_full_next = ctrl_queue_full && !in_desc_pop;
  assign ctrl_push_reject = ctrl_push_req && (ctrl_queue_full || ctrl_push_refused_q);
  assign ctrl_push_ok = ctrl_push_req && !ctrl_push_reject;

  assign ctrl_push_rec[CE_REC_ERASED_BIT] = 1'b0;
  assign ctrl_push_rec[CE_REC_TAG_LSB+:CE_TAG_W] = ctrl_tag_q;
  assign ctrl_push_rec[CE_REC_NCODE_LSB+:CTRL_NCODE_W] = ctrl_ncode_q;
  assign ctrl_push_rec[CE_REC_MASK_LSB+:CE_MASK_W] = ctrl_mask_q;
  assign ctrl_push_rec[CE_REC_Q_LSB+:CE_Q_W] = ctrl_root_q;
  assign ctrl_push_rec[CE_REC_L_LSB+:CE_L_W] = ctrl_taps_q;
  assign ctrl_push_rec[CE_REC_M_LSB+:CE_M_W] = ctrl_noise_exp_q;
  assign ctrl_push_rec[CE_REC_T_LSB+:CE_T_W] = ctrl_thresh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_tag_q <= {CE_TAG_W{1'b0}};
    end else if (ctrl_push_ok) begin
      ctrl_tag_q <= ctrl_tag_q + 1'b1;
    end
  end

  bz_fifo #(
      .WIDTH (CE_REC_W),
      .DEPTH (CE_QDEPTH),
      .ADDR_W(CTRL_QPTR_W)
  ) u_desc_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ctrl_push_ok),
      .fifo_in_ready (ctrl_queue_room),
      .fifo_in_data  (ctrl_push_rec),
      .fifo_out_valid(ctrl_desc_valid),
      .fifo_out_ready(in_desc_pop),
      .fifo_out_data (ctrl_desc_rec),
      .fifo_level    (ctrl_queue_level)
  );

  // Status FIFO. A push and a pop in one cycle both take effect, also when
  // the FIFO is full, which the common FIFO would refuse.
  assign ctrl_stat_valid = (ctrl_stat_level_q != {CE_F_LEVEL_W{1'b0}});
  assign ctrl_stat_room  = (ctrl_stat_level_q != CTRL_STAT_FULL);
  assign ctrl_stat_pop   = ctrl_wr && ctrl_pop_sel_q && ctrl_stat_valid;
  assign ctrl_stat_push  = noise_stat_push && (ctrl_stat_room || ctrl_stat_pop);
  assign ctrl_stat_head  = ctrl_stat_mem_q[ctrl_stat_rd_q];

  always @(posedge clk) begin
    if (ctrl_stat_push) begin
      ctrl_stat_mem_q[ctrl_stat_wr_q] <= noise_stat_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_stat_wr_q <= {CTRL_QPTR_W{1'b0}};
      ctrl_stat_rd_q <= {CTRL_QPTR_W{1'b0}};
      ctrl_stat_level_q <= {CE_F_LEVEL_W{1'b0}};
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
  genvar i;
  generate
    for (i = 0; i < CE_NUSR; i = i + 1) begin : g_user_events
      assign ctrl_cnt_amount[(CTRL_CNT_EST_SAT+i)*CE_SAT_INC_W+:CE_SAT_INC_W] =
          dft_sat_inc[i*CE_SAT_INC_W+:CE_SAT_INC_W];
    end

    for (i = 0; i < CTRL_NCNT; i = i + 1) begin : g_counters
      assign ctrl_cnt_sel[i]   = ctrl_sel_cnt && (ctrl_cnt_idx == i);
      assign ctrl_cnt_clear[i] = ctrl_wr && ctrl_cnt_sel_q[i];

      bz_ctrl_counter #(
          .CNT_W   (CE_CNT_W),
          .AMOUNT_W(CE_SAT_INC_W)
      ) u_counter (
          .clk        (clk),
          .rst_n      (rst_n),
          .cnt_clear  (ctrl_cnt_clear[i]),
          .cnt_amount (ctrl_cnt_amount[i*CE_SAT_INC_W+:CE_SAT_INC_W]),
          .cnt_value  (ctrl_cnt_value[i*CE_CNT_W+:CE_CNT_W]),
          .cnt_reached(ctrl_cnt_reached[i])
      );
    end
  endgenerate

  assign ctrl_cnt_amount[CTRL_CNT_ERR_DESC*CE_SAT_INC_W+:CE_SAT_INC_W] = {
    {(CE_SAT_INC_W - 1) {1'b0}}, ctrl_push_reject
  };
  assign ctrl_cnt_amount[CTRL_CNT_ERR_PIL*CE_SAT_INC_W+:CE_SAT_INC_W] = {
    {(CE_SAT_INC_W - CTRL_ERR_INC_W) {1'b0}}, in_err_inc
  };
  assign ctrl_cnt_amount[CTRL_CNT_SLOTS_DONE*CE_SAT_INC_W+:CE_SAT_INC_W] = {
    {(CE_SAT_INC_W - 1) {1'b0}}, out_slot_done
  };

  // Padded to a power of two so that the read index cannot run off the end
  assign ctrl_cnt_read = {
    {(((1 << CTRL_CNT_IDX_W) - CTRL_NCNT) * CE_CNT_W) {1'b0}}, ctrl_cnt_value
  };

  // Interrupt sources
  assign ctrl_irq_set[CE_IRQ_STATUS] = 1'b0;
  assign ctrl_irq_set[CE_IRQ_DESC_ERR] = ctrl_push_reject;
  assign ctrl_irq_set[CE_IRQ_PIL_ERR] = |in_err_inc;
  assign ctrl_irq_set[CE_IRQ_EST_SAT] = |dft_sat_inc;
  assign ctrl_irq_set[CE_IRQ_SLOT_DONE] = out_slot_done;
  assign ctrl_irq_set[CE_IRQ_CNT_SAT] = |ctrl_cnt_reached;

  // A set in the cycle of the W1C wins
  assign ctrl_irq_clear = (ctrl_wr && ctrl_irq_status_sel_q) ? pwdata[CE_IRQ_W-1:0] :
                                                             {CE_IRQ_W{1'b0}};

  // STATUS is not sticky: it shows the FIFO and ignores the W1C
  assign ctrl_irq_status = {ctrl_irq_sticky_q[CE_IRQ_W-1:CE_IRQ_STATUS+1], ctrl_stat_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_irq_sticky_q <= {CE_IRQ_W{1'b0}};
      ctrl_irq_q <= 1'b0;
    end else begin
      ctrl_irq_sticky_q <= (ctrl_irq_sticky_q & ~ctrl_irq_clear) | ctrl_irq_set;
      ctrl_irq_q <= |(ctrl_irq_status & ctrl_irq_enable_q);
    end
  end

  assign irq = ctrl_irq_q;

  // Read data
  always @(*) begin
    ctrl_rd_data = {CE_APB_DATA_W{1'b0}};
    case (paddr)
      CE_R_ID: begin
        ctrl_rd_data = CE_ID_VALUE;
      end
      CE_R_DESC_SIZE: begin
        ctrl_rd_data[CE_F_SIZE_NCODE_LSB+:CTRL_NCODE_W] = ctrl_ncode_q;
        ctrl_rd_data[CE_F_SIZE_MASK_LSB+:CE_MASK_W] = ctrl_mask_q;
      end
      CE_R_DESC_ROOT: begin
        ctrl_rd_data[CE_F_ROOT_Q_LSB+:CE_Q_W] = ctrl_root_q;
      end
      CE_R_DESC_WIN: begin
        ctrl_rd_data[CE_F_WIN_L_LSB+:CE_L_W] = ctrl_taps_q;
        ctrl_rd_data[CE_F_WIN_M_LSB+:CE_M_W] = ctrl_noise_exp_q;
        ctrl_rd_data[CE_F_WIN_T_LSB+:CE_T_W] = ctrl_thresh_q;
      end
      CE_R_QUEUE: begin
        ctrl_rd_data[CE_F_QUEUE_LEVEL_LSB+:CE_F_LEVEL_W] = ctrl_queue_level;
        ctrl_rd_data[CE_F_QUEUE_TAG_LSB+:CE_TAG_W] = ctrl_tag_q;
        ctrl_rd_data[CE_F_QUEUE_FULL_BIT] = ctrl_queue_full;
      end
      CE_R_STATUS: begin
        if (ctrl_stat_valid) begin
          ctrl_rd_data[CE_F_STAT_NV_LSB+:CE_NV_W] = ctrl_stat_head[CE_NV_W-1:0];
          ctrl_rd_data[CE_F_STAT_TAG_LSB+:CE_TAG_W] = ctrl_stat_head[CE_NV_W+:CE_TAG_W];
          ctrl_rd_data[CE_F_STAT_ERASED_BIT] = ctrl_stat_head[CE_STAT_W-1];
          ctrl_rd_data[CE_F_STAT_LEVEL_LSB+:CE_F_LEVEL_W] = ctrl_stat_level_q;
          ctrl_rd_data[CE_F_STAT_VALID_BIT] = 1'b1;
        end
      end
      CE_R_IRQ_STATUS: begin
        ctrl_rd_data[CE_IRQ_W-1:0] = ctrl_irq_status;
      end
      CE_R_IRQ_ENABLE: begin
        ctrl_rd_data[CE_IRQ_W-1:0] = ctrl_irq_enable_q;
      end
      default: begin
        if (ctrl_sel_cnt) begin
          ctrl_rd_data[CE_CNT_W-1:0] = ctrl_cnt_read[ctrl_cnt_idx*CE_CNT_W+:CE_CNT_W];
        end
      end
    endcase
  end

  // Take the selects of the push, the pop, IRQ_STATUS and the counters, and
  // the push refusal, at the end of the setup phase and of any access cycle
  // that waits for pready. These flops need no reset, because every access
  // follows a cycle that loads them.
  always @(posedge clk) begin
    if (psel && !ctrl_access) begin
      ctrl_push_sel_q <= ctrl_sel_push;
      ctrl_push_refused_q <= ctrl_queue_full_next || ctrl_desc_bad;
      ctrl_pop_sel_q <= ctrl_sel_pop;
      ctrl_irq_status_sel_q <= ctrl_sel_irq_status;
      ctrl_cnt_sel_q <= ctrl_cnt_sel;
    end
  end

  // Response flops, loaded in the same cycles and cleared in every other one,
  // so they hold zero outside the access that follows their setup phase
  always @(posedge clk) begin
    if (psel && !ctrl_access) begin
      ctrl_rd_data_q <= pwrite ? {CE_APB_DATA_W{1'b0}} : ctrl_rd_data;
      ctrl_err_q <= !ctrl_mapped ||
                    pwrite && ctrl_sel_push && (ctrl_queue_full_next || ctrl_desc_bad);
    end else begin
      ctrl_rd_data_q <= {CE_APB_DATA_W{1'b0}};
      ctrl_err_q <= 1'b0;
    end
  end

  // The gate keeps the response low until pready rises, because an access
  // that waits through a reset finds the response flops loaded.
  assign prdata  = ctrl_rd_data_q & {CE_APB_DATA_W{ctrl_live_q}};
  assign pslverr = ctrl_err_q && ctrl_live_q;

endmodule
