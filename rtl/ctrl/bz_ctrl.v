// Control unit: APB register file, descriptor staging and queue, status,
// event counters and the interrupt. Every access completes in its first access
// cycle once PREADY has risen, one edge after the internal reset releases.
// Read data, the address check and the push refusal are decided in the setup
// phase and leave from flops, so no APB input reaches PRDATA or PSLVERR in the
// access cycle. Events from the other units are counted in the cycle they
// arrive.
module bz_ctrl #(
    parameter integer BUILD = 0
) (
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
    ctrl_ld_valid,
    ctrl_ld_desc,
    chan_ld_done,
    chan_ld_erased,
    chan_ld_plane,
    chan_ld_gbuf,
    ctrl_in_valid,
    ctrl_in_desc,
    ctrl_in_erased,
    ctrl_in_plane,
    ctrl_in_gbuf,
    mf_in_done,
    seq_rt_done,
    seq_st_valid,
    seq_st_tag,
    seq_st_blk,
    seq_st_gamma,
    seq_st_rho,
    chan_ev_chan_err,
    mf_ev_ant_err,
    sol_ev_pivot,
    dm_ev_sat,
    comb_ev_late,
    comb_ev_frame,
    ctrl_late_timeout,
    ctrl_tail_tag,
    ctrl_queue_nblk
);

  `include "bz_defs.vh"
  `include "bz_regs.vh"
  `include "bz_ctrl.vh"


  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [CTRL_APB_ADDR_W-1:0] paddr;
  input wire [CTRL_APB_DATA_W-1:0] pwdata;
  input wire [CTRL_APB_STRB_W-1:0] pstrb;
  input wire [CTRL_APB_PROT_W-1:0] pprot;
  output wire [CTRL_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Queue
  output wire ctrl_ld_valid;
  output wire [BZ_DESC_W-1:0] ctrl_ld_desc;
  input wire chan_ld_done;
  input wire chan_ld_erased;
  input wire chan_ld_plane;
  input wire [CTRL_GBUF_W-1:0] chan_ld_gbuf;
  output wire ctrl_in_valid;
  output wire [BZ_DESC_W-1:0] ctrl_in_desc;
  output wire ctrl_in_erased;
  output wire ctrl_in_plane;
  output wire [CTRL_GBUF_W-1:0] ctrl_in_gbuf;
  input wire mf_in_done;
  input wire seq_rt_done;

  // Status and events
  input wire seq_st_valid;
  input wire [BZ_TAG_W-1:0] seq_st_tag;
  input wire [BZ_BLK_W-1:0] seq_st_blk;
  input wire [BZ_NUSR*BZ_GAMMA_W-1:0] seq_st_gamma;
  input wire [BZ_NUSR*BZ_RHO_W-1:0] seq_st_rho;
  input wire chan_ev_chan_err;
  input wire mf_ev_ant_err;
  input wire [BZ_NUSR-1:0] sol_ev_pivot;
  input wire [BZ_NUSR*BZ_SATCNT_W-1:0] dm_ev_sat;
  input wire [BZ_NRU-1:0] comb_ev_late;
  input wire [BZ_NRU-1:0] comb_ev_frame;
  output wire [CTRL_LATE_W-1:0] ctrl_late_timeout;
  output wire [BZ_TAG_W-1:0] ctrl_tail_tag;
  output wire [BZ_QDEPTH*BZ_BLK_W-1:0] ctrl_queue_nblk;

  // Staging, timeout and interrupt registers
  reg [CTRL_NCODE_W-1:0] ctrl_ncode_q;
  reg [BZ_D_CP_W-1:0] ctrl_cp_q;
  reg [BZ_D_PASS_W-1:0] ctrl_passes_q;
  reg [BZ_BLK_W-1:0] ctrl_blocks_q;
  reg [BZ_NUSR-1:0] ctrl_mask_q;
  reg [CTRL_MOD_W-1:0] ctrl_mod_q;
  reg [CTRL_NOISE_W-1:0] ctrl_noise_q;
  reg [CTRL_LATE_W-1:0] ctrl_late_q;
  reg [BZ_IRQ_W-1:0] ctrl_irq_status_q;
  reg [BZ_IRQ_W-1:0] ctrl_irq_enable_q;
  reg ctrl_irq_q;

  // Status registers
  reg [BZ_NUSR*BZ_GAMMA_W-1:0] ctrl_gamma_q;
  reg [BZ_NUSR*BZ_RHO_W-1:0] ctrl_rho_q;
  reg [BZ_TAG_W-1:0] ctrl_st_tag_q;
  reg [BZ_BLK_W-1:0] ctrl_st_blk_q;
  reg ctrl_st_valid_q;
  reg [CTRL_STAT_COUNT_W-1:0] ctrl_st_count_q;

  // Decode
  reg ctrl_live_q;
  wire ctrl_access;
  wire ctrl_wr;
  wire ctrl_aligned;
  wire ctrl_sel_id;
  wire ctrl_sel_build;
  wire ctrl_sel_size;
  wire ctrl_sel_iter;
  wire ctrl_sel_mod;
  wire ctrl_sel_noise;
  wire ctrl_sel_push;
  wire ctrl_sel_queue;
  wire ctrl_sel_late;
  wire ctrl_sel_irq_status;
  wire ctrl_sel_irq_enable;
  wire ctrl_sel_gamma;
  wire ctrl_sel_rho;
  wire ctrl_sel_stat;
  reg ctrl_sel_cnt;
  reg [CTRL_CNT_IDX_W-1:0] ctrl_cnt_idx;
  wire ctrl_mapped;
  wire [CTRL_USER_W-1:0] ctrl_user;

  // Queue and counter wiring
  wire [CTRL_REC_W-1:0] ctrl_push_desc;
  wire ctrl_push_req;
  wire ctrl_push_reject;
  wire ctrl_retire_ack;
  wire [BZ_TAG_W-1:0] ctrl_retire_tag;
  wire [CTRL_QUEUE_LEVEL_W-1:0] ctrl_level;
  wire ctrl_full;
  wire ctrl_full_next;
  wire ctrl_desc_bad;
  wire [BZ_NUSR-1:0] ctrl_st_mask;
  wire [CTRL_NCNT*BZ_SATCNT_W-1:0] ctrl_cnt_amount;
  wire [CTRL_NCNT-1:0] ctrl_cnt_clear;
  wire [CTRL_NCNT*BZ_CNT_W-1:0] ctrl_cnt_value;
  wire [CTRL_NCNT-1:0] ctrl_cnt_reached;
  wire [(1<<CTRL_CNT_IDX_W)*BZ_CNT_W-1:0] ctrl_cnt_read;
  wire [BZ_NUSR*BZ_GAMMA_W-1:0] ctrl_st_gamma_masked;
  wire [BZ_NUSR*BZ_RHO_W-1:0] ctrl_st_rho_masked;
  wire [BZ_IRQ_W-1:0] ctrl_irq_set;
  wire [BZ_IRQ_W-1:0] ctrl_irq_clear;
  reg [CTRL_APB_DATA_W-1:0] ctrl_rd_data;
  reg [CTRL_APB_DATA_W-1:0] ctrl_rd_data_q;
  reg ctrl_err_q;
  reg ctrl_push_sel_q;
  reg ctrl_irq_status_sel_q;
  wire [CTRL_NCNT-1:0] ctrl_cnt_sel;
  reg [CTRL_NCNT-1:0] ctrl_cnt_sel_q;
  wire ctrl_unused;

  // PSTRB, PPROT and the top write byte are ignored
  assign ctrl_unused = ^{pstrb, pprot, pwdata[CTRL_APB_DATA_W-1:24]};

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
  assign ctrl_aligned = (paddr[1:0] == 2'b00);
  assign ctrl_user = paddr[4:2];
  assign ctrl_sel_id = (paddr == BZ_R_ID);
  assign ctrl_sel_build = (paddr == BZ_R_BUILD);
  assign ctrl_sel_size = (paddr == BZ_R_DESC_SIZE);
  assign ctrl_sel_iter = (paddr == BZ_R_DESC_ITER);
  assign ctrl_sel_mod = (paddr == BZ_R_DESC_MOD);
  assign ctrl_sel_noise = (paddr == BZ_R_DESC_NOISE);
  assign ctrl_sel_push = (paddr == BZ_R_DESC_PUSH);
  assign ctrl_sel_queue = (paddr == BZ_R_QUEUE);
  assign ctrl_sel_late = (paddr == BZ_R_LATE_TIMEOUT);
  assign ctrl_sel_irq_status = (paddr == BZ_R_IRQ_STATUS);
  assign ctrl_sel_irq_enable = (paddr == BZ_R_IRQ_ENABLE);
  assign ctrl_sel_gamma = ctrl_aligned && (paddr[11:5] == BZ_R_GAMMA0[11:5]);
  assign ctrl_sel_rho = ctrl_aligned && (paddr[11:5] == BZ_R_RHO0[11:5]);
  assign ctrl_sel_stat = (paddr == BZ_R_STATUS_TAG);

  // Counter bank index
  always @(*) begin
    ctrl_sel_cnt = ctrl_aligned;
    ctrl_cnt_idx = {CTRL_CNT_IDX_W{1'b0}};
    if (paddr[11:4] == BZ_R_ERR_DESC[11:4]) begin
      ctrl_cnt_idx = CTRL_CNT_ERR_DESC[CTRL_CNT_IDX_W-1:0] + {3'b0, paddr[3:2]};
    end else if (paddr[11:4] == BZ_R_RU_LATE0[11:4]) begin
      ctrl_cnt_idx = CTRL_CNT_RU_LATE[CTRL_CNT_IDX_W-1:0] + {3'b0, paddr[3:2]};
    end else if (paddr[11:4] == BZ_R_RU_FRAME0[11:4]) begin
      ctrl_cnt_idx = CTRL_CNT_RU_FRAME[CTRL_CNT_IDX_W-1:0] + {3'b0, paddr[3:2]};
    end else if (paddr[11:5] == BZ_R_LLR_SAT0[11:5]) begin
      ctrl_cnt_idx = CTRL_CNT_LLR_SAT[CTRL_CNT_IDX_W-1:0] + {2'b0, paddr[4:2]};
    end else if (paddr[11:5] == BZ_R_PIVOT0[11:5]) begin
      ctrl_cnt_idx = CTRL_CNT_PIVOT[CTRL_CNT_IDX_W-1:0] + {2'b0, paddr[4:2]};
    end else begin
      ctrl_sel_cnt = 1'b0;
    end
  end

  assign ctrl_mapped = ctrl_sel_id || ctrl_sel_build || ctrl_sel_size || ctrl_sel_iter ||
                       ctrl_sel_mod || ctrl_sel_noise || ctrl_sel_push || ctrl_sel_queue ||
                       ctrl_sel_late || ctrl_sel_irq_status || ctrl_sel_irq_enable ||
                       ctrl_sel_cnt || ctrl_sel_gamma || ctrl_sel_rho || ctrl_sel_stat;

  // Push refusal for the response. The queue's range check reads only the
  // staging registers, which only the access itself can write. Only a push
  // adds to the queue and only a retire frees an entry, so the queue is full
  // in the access cycle exactly when it is full in the setup cycle and no
  // slot retires there.
  assign ctrl_full_next = ctrl_full && !ctrl_retire_ack;

  // Descriptor push
  assign ctrl_push_req = ctrl_wr && ctrl_push_sel_q;
  assign ctrl_push_desc[BZ_D_NCODE_LSB+:CTRL_NCODE_W] = ctrl_ncode_q;
  assign ctrl_push_desc[BZ_D_CP_LSB+:BZ_D_CP_W] = ctrl_cp_q;
  assign ctrl_push_desc[BZ_D_PASS_LSB+:BZ_D_PASS_W] = ctrl_passes_q;
  assign ctrl_push_desc[BZ_D_NBLK_LSB+:BZ_BLK_W] = ctrl_blocks_q;
  assign ctrl_push_desc[BZ_D_MASK_LSB+:BZ_NUSR] = ctrl_mask_q;
  assign ctrl_push_desc[BZ_D_MOD_LSB+:CTRL_MOD_W] = ctrl_mod_q;
  assign ctrl_push_desc[BZ_D_NOISE_LSB+:CTRL_NOISE_W] = ctrl_noise_q;

  bz_ctrl_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_push_req(ctrl_push_req),
      .ctrl_push_desc(ctrl_push_desc),
      .ctrl_push_reject(ctrl_push_reject),
      .ctrl_desc_bad(ctrl_desc_bad),
      .ctrl_retire_ack(ctrl_retire_ack),
      .ctrl_tail_tag(ctrl_tail_tag),
      .ctrl_retire_tag(ctrl_retire_tag),
      .ctrl_level(ctrl_level),
      .ctrl_full(ctrl_full),
      .ctrl_look_idx(seq_st_tag[CTRL_QIDX_W-1:0]),
      .ctrl_look_mask(ctrl_st_mask),
      .ctrl_queue_nblk(ctrl_queue_nblk),
      .ctrl_ld_valid(ctrl_ld_valid),
      .ctrl_ld_desc(ctrl_ld_desc),
      .chan_ld_done(chan_ld_done),
      .chan_ld_erased(chan_ld_erased),
      .chan_ld_plane(chan_ld_plane),
      .chan_ld_gbuf(chan_ld_gbuf),
      .ctrl_in_valid(ctrl_in_valid),
      .ctrl_in_desc(ctrl_in_desc),
      .ctrl_in_erased(ctrl_in_erased),
      .ctrl_in_plane(ctrl_in_plane),
      .ctrl_in_gbuf(ctrl_in_gbuf),
      .mf_in_done(mf_in_done),
      .seq_rt_done(seq_rt_done)
  );

  // Event counters
  genvar i;
  generate
    for (i = 0; i < BZ_NRU; i = i + 1) begin : g_ru_events
      assign ctrl_cnt_amount[(CTRL_CNT_RU_LATE+i)*BZ_SATCNT_W+:BZ_SATCNT_W] = {
        {(BZ_SATCNT_W - 1) {1'b0}}, comb_ev_late[i]
      };
      assign ctrl_cnt_amount[(CTRL_CNT_RU_FRAME+i)*BZ_SATCNT_W+:BZ_SATCNT_W] = {
        {(BZ_SATCNT_W - 1) {1'b0}}, comb_ev_frame[i]
      };
    end

    for (i = 0; i < BZ_NUSR; i = i + 1) begin : g_user_events
      assign ctrl_cnt_amount[(CTRL_CNT_LLR_SAT+i)*BZ_SATCNT_W+:BZ_SATCNT_W] =
          dm_ev_sat[i*BZ_SATCNT_W+:BZ_SATCNT_W];
      assign ctrl_cnt_amount[(CTRL_CNT_PIVOT+i)*BZ_SATCNT_W+:BZ_SATCNT_W] = {
        {(BZ_SATCNT_W - 1) {1'b0}}, sol_ev_pivot[i]
      };
    end

    for (i = 0; i < CTRL_NCNT; i = i + 1) begin : g_counters
      assign ctrl_cnt_sel[i]   = ctrl_sel_cnt && (ctrl_cnt_idx == i);
      assign ctrl_cnt_clear[i] = ctrl_wr && ctrl_cnt_sel_q[i];

      bz_ctrl_counter #(
          .CNT_W(BZ_CNT_W),
          .AMOUNT_W(BZ_SATCNT_W)
      ) u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .cnt_clear(ctrl_cnt_clear[i]),
          .cnt_amount(ctrl_cnt_amount[i*BZ_SATCNT_W+:BZ_SATCNT_W]),
          .cnt_value(ctrl_cnt_value[i*BZ_CNT_W+:BZ_CNT_W]),
          .cnt_reached(ctrl_cnt_reached[i])
      );
    end
  endgenerate

  assign ctrl_cnt_amount[CTRL_CNT_ERR_DESC*BZ_SATCNT_W+:BZ_SATCNT_W] = {
    {(BZ_SATCNT_W - 1) {1'b0}}, ctrl_push_reject
  };
  assign ctrl_cnt_amount[CTRL_CNT_ERR_ANT*BZ_SATCNT_W+:BZ_SATCNT_W] = {
    {(BZ_SATCNT_W - 1) {1'b0}}, mf_ev_ant_err
  };
  assign ctrl_cnt_amount[CTRL_CNT_ERR_CHAN*BZ_SATCNT_W+:BZ_SATCNT_W] = {
    {(BZ_SATCNT_W - 1) {1'b0}}, chan_ev_chan_err
  };
  assign ctrl_cnt_amount[CTRL_CNT_SLOTS_DONE*BZ_SATCNT_W+:BZ_SATCNT_W] = {
    {(BZ_SATCNT_W - 1) {1'b0}}, ctrl_retire_ack
  };

  // Padded to a power of two so that the read index cannot run off the end
  assign ctrl_cnt_read = {
    {(((1 << CTRL_CNT_IDX_W) - CTRL_NCNT) * BZ_CNT_W) {1'b0}}, ctrl_cnt_value
  };

  // Staging, timeout and enable registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ncode_q <= {CTRL_NCODE_W{1'b0}};
      ctrl_cp_q <= {BZ_D_CP_W{1'b0}};
      ctrl_passes_q <= {BZ_D_PASS_W{1'b0}};
      ctrl_blocks_q <= {BZ_BLK_W{1'b0}};
      ctrl_mask_q <= {BZ_NUSR{1'b0}};
      ctrl_mod_q <= {CTRL_MOD_W{1'b0}};
      ctrl_noise_q <= {CTRL_NOISE_W{1'b0}};
      ctrl_late_q <= BZ_LATE_RESET[CTRL_LATE_W-1:0];
      ctrl_irq_enable_q <= {BZ_IRQ_W{1'b0}};
    end else if (ctrl_wr) begin
      if (ctrl_sel_size) begin
        ctrl_ncode_q <= pwdata[CTRL_SIZE_NCODE_LSB+:CTRL_NCODE_W];
        ctrl_cp_q <= pwdata[CTRL_SIZE_CP_LSB+:BZ_D_CP_W];
      end
      if (ctrl_sel_iter) begin
        ctrl_passes_q <= pwdata[CTRL_ITER_PASS_LSB+:BZ_D_PASS_W];
        ctrl_blocks_q <= pwdata[CTRL_ITER_NBLK_LSB+:BZ_BLK_W];
        ctrl_mask_q   <= pwdata[CTRL_ITER_MASK_LSB+:BZ_NUSR];
      end
      if (ctrl_sel_mod) begin
        ctrl_mod_q <= pwdata[CTRL_MOD_W-1:0];
      end
      if (ctrl_sel_noise) begin
        ctrl_noise_q <= pwdata[CTRL_NOISE_W-1:0];
      end
      if (ctrl_sel_late) begin
        ctrl_late_q <= pwdata[CTRL_LATE_W-1:0];
      end
      if (ctrl_sel_irq_enable) begin
        ctrl_irq_enable_q <= pwdata[BZ_IRQ_W-1:0];
      end
    end
  end

  assign ctrl_late_timeout = ctrl_late_q;

  // Interrupt sources
  assign ctrl_irq_set[BZ_IRQ_SLOT_DONE] = ctrl_retire_ack;
  assign ctrl_irq_set[BZ_IRQ_DESC_ERR] = ctrl_push_reject;
  assign ctrl_irq_set[BZ_IRQ_ANT_ERR] = mf_ev_ant_err;
  assign ctrl_irq_set[BZ_IRQ_CHAN_ERR] = chan_ev_chan_err;
  assign ctrl_irq_set[BZ_IRQ_RU_LATE] = |comb_ev_late;
  assign ctrl_irq_set[BZ_IRQ_RU_FRAME] = |comb_ev_frame;
  assign ctrl_irq_set[BZ_IRQ_LLR_SAT] = |dm_ev_sat;
  assign ctrl_irq_set[BZ_IRQ_PIVOT] = |sol_ev_pivot;
  assign ctrl_irq_set[BZ_IRQ_CNT_SAT] = |ctrl_cnt_reached;

  // A set in the cycle of the W1C wins
  assign ctrl_irq_clear = (ctrl_wr && ctrl_irq_status_sel_q) ? pwdata[BZ_IRQ_W-1:0] :
                                                             {BZ_IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_irq_status_q <= {BZ_IRQ_W{1'b0}};
      ctrl_irq_q <= 1'b0;
    end else begin
      ctrl_irq_status_q <= (ctrl_irq_status_q & ~ctrl_irq_clear) | ctrl_irq_set;
      ctrl_irq_q <= |(ctrl_irq_status_q & ctrl_irq_enable_q);
    end
  end

  assign irq = ctrl_irq_q;

  // Block status, inactive users forced to zero
  generate
    for (i = 0; i < BZ_NUSR; i = i + 1) begin : g_status_mask
      assign ctrl_st_gamma_masked[i*BZ_GAMMA_W+:BZ_GAMMA_W] =
          seq_st_gamma[i*BZ_GAMMA_W+:BZ_GAMMA_W] & {BZ_GAMMA_W{ctrl_st_mask[i]}};
      assign ctrl_st_rho_masked[i*BZ_RHO_W+:BZ_RHO_W] =
          seq_st_rho[i*BZ_RHO_W+:BZ_RHO_W] & {BZ_RHO_W{ctrl_st_mask[i]}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_gamma_q <= {(BZ_NUSR * BZ_GAMMA_W) {1'b0}};
      ctrl_rho_q <= {(BZ_NUSR * BZ_RHO_W) {1'b0}};
      ctrl_st_tag_q <= {BZ_TAG_W{1'b0}};
      ctrl_st_blk_q <= {BZ_BLK_W{1'b0}};
      ctrl_st_valid_q <= 1'b0;
      ctrl_st_count_q <= {CTRL_STAT_COUNT_W{1'b0}};
    end else if (seq_st_valid) begin
      ctrl_gamma_q <= ctrl_st_gamma_masked;
      ctrl_rho_q <= ctrl_st_rho_masked;
      ctrl_st_tag_q <= seq_st_tag;
      ctrl_st_blk_q <= seq_st_blk;
      ctrl_st_valid_q <= 1'b1;
      ctrl_st_count_q <= ctrl_st_count_q + 1'b1;
    end
  end

  // Read data
  always @(*) begin
    ctrl_rd_data = {CTRL_APB_DATA_W{1'b0}};
    case (paddr)
      BZ_R_ID: begin
        ctrl_rd_data = BZ_ID_VALUE;
      end
      BZ_R_BUILD: begin
        ctrl_rd_data[0] = BUILD[0];
      end
      BZ_R_DESC_SIZE: begin
        ctrl_rd_data[CTRL_SIZE_NCODE_LSB+:CTRL_NCODE_W] = ctrl_ncode_q;
        ctrl_rd_data[CTRL_SIZE_CP_LSB+:BZ_D_CP_W] = ctrl_cp_q;
      end
      BZ_R_DESC_ITER: begin
        ctrl_rd_data[CTRL_ITER_PASS_LSB+:BZ_D_PASS_W] = ctrl_passes_q;
        ctrl_rd_data[CTRL_ITER_NBLK_LSB+:BZ_BLK_W] = ctrl_blocks_q;
        ctrl_rd_data[CTRL_ITER_MASK_LSB+:BZ_NUSR] = ctrl_mask_q;
      end
      BZ_R_DESC_MOD: begin
        ctrl_rd_data[CTRL_MOD_W-1:0] = ctrl_mod_q;
      end
      BZ_R_DESC_NOISE: begin
        ctrl_rd_data[CTRL_NOISE_W-1:0] = ctrl_noise_q;
      end
      BZ_R_QUEUE: begin
        ctrl_rd_data[CTRL_QUEUE_LEVEL_LSB+:CTRL_QUEUE_LEVEL_W] = ctrl_level;
        ctrl_rd_data[CTRL_QUEUE_NEXT_LSB+:BZ_TAG_W] = ctrl_tail_tag;
        ctrl_rd_data[CTRL_QUEUE_OLDEST_LSB+:BZ_TAG_W] = ctrl_retire_tag;
        ctrl_rd_data[CTRL_QUEUE_FULL_BIT] = ctrl_full;
      end
      BZ_R_LATE_TIMEOUT: begin
        ctrl_rd_data[CTRL_LATE_W-1:0] = ctrl_late_q;
      end
      BZ_R_IRQ_STATUS: begin
        ctrl_rd_data[BZ_IRQ_W-1:0] = ctrl_irq_status_q;
      end
      BZ_R_IRQ_ENABLE: begin
        ctrl_rd_data[BZ_IRQ_W-1:0] = ctrl_irq_enable_q;
      end
      BZ_R_STATUS_TAG: begin
        ctrl_rd_data[CTRL_STAT_BLK_LSB+:BZ_BLK_W] = ctrl_st_blk_q;
        ctrl_rd_data[CTRL_STAT_TAG_LSB+:BZ_TAG_W] = ctrl_st_tag_q;
        ctrl_rd_data[CTRL_STAT_VALID_BIT] = ctrl_st_valid_q;
        ctrl_rd_data[CTRL_STAT_COUNT_LSB+:CTRL_STAT_COUNT_W] = ctrl_st_count_q;
      end
      default: begin
        if (ctrl_sel_cnt) begin
          ctrl_rd_data[BZ_CNT_W-1:0] = ctrl_cnt_read[ctrl_cnt_idx*BZ_CNT_W+:BZ_CNT_W];
        end else if (ctrl_sel_gamma) begin
          ctrl_rd_data[BZ_GAMMA_W-1:0] = ctrl_gamma_q[ctrl_user*BZ_GAMMA_W+:BZ_GAMMA_W];
        end else if (ctrl_sel_rho) begin
          ctrl_rd_data[BZ_RHO_W-1:0] = ctrl_rho_q[ctrl_user*BZ_RHO_W+:BZ_RHO_W];
        end
      end
    endcase
  end

  // Take the selects of DESC_PUSH, IRQ_STATUS and the counters at the end of
  // the setup phase, and of any access cycle that waits for pready, so that
  // those writes start from flops and not from the input delay of paddr. These
  // flops need no reset, because every access follows a cycle that loads them.
  always @(posedge clk) begin
    if (psel && !ctrl_access) begin
      ctrl_push_sel_q <= ctrl_sel_push;
      ctrl_irq_status_sel_q <= ctrl_sel_irq_status;
      ctrl_cnt_sel_q <= ctrl_cnt_sel;
    end
  end

  // Response flops, loaded in the same cycles and cleared in every other one,
  // so they hold zero outside the access that follows their setup phase
  always @(posedge clk) begin
    if (psel && !ctrl_access) begin
      ctrl_rd_data_q <= pwrite ? {CTRL_APB_DATA_W{1'b0}} : ctrl_rd_data;
      ctrl_err_q <= !ctrl_mapped || pwrite && ctrl_sel_push && (ctrl_full_next || ctrl_desc_bad);
    end else begin
      ctrl_rd_data_q <= {CTRL_APB_DATA_W{1'b0}};
      ctrl_err_q <= 1'b0;
    end
  end

  // The gate keeps the response low until pready rises, because an access
  // that waits through a reset finds the response flops loaded.
  assign prdata  = ctrl_rd_data_q & {CTRL_APB_DATA_W{ctrl_live_q}};
  assign pslverr = ctrl_err_q && ctrl_live_q;

endmodule
