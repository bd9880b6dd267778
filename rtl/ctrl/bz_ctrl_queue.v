// Descriptor queue of four entries with a tail and three cursors. Every cursor
// is a 4-bit slot tag, so the tail is the next slot tag, the level is tail minus
// retire and an entry's ring index is the low two bits of its tag. We only ever
// advance a cursor that has an entry ahead of it, which keeps
// retire <= ingress <= loader <= tail whatever the neighbours do.
module bz_ctrl_queue (
    clk,
    rst_n,
    ctrl_push_req,
    ctrl_push_desc,
    ctrl_push_reject,
    ctrl_desc_bad,
    ctrl_retire_ack,
    ctrl_tail_tag,
    ctrl_retire_tag,
    ctrl_level,
    ctrl_full,
    ctrl_look_idx,
    ctrl_look_mask,
    ctrl_queue_nblk,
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
    seq_rt_done
);

  `include "bz_defs.vh"
  `include "bz_ctrl.vh"


  input wire clk;
  input wire rst_n;

  input wire ctrl_push_req;
  input wire [CTRL_REC_W-1:0] ctrl_push_desc;
  output wire ctrl_push_reject;
  output wire ctrl_desc_bad;
  output wire ctrl_retire_ack;
  output wire [BZ_TAG_W-1:0] ctrl_tail_tag;
  output wire [BZ_TAG_W-1:0] ctrl_retire_tag;
  output wire [CTRL_QUEUE_LEVEL_W-1:0] ctrl_level;
  output wire ctrl_full;
  input wire [CTRL_QIDX_W-1:0] ctrl_look_idx;
  output wire [BZ_NUSR-1:0] ctrl_look_mask;
  output wire [BZ_QDEPTH*BZ_BLK_W-1:0] ctrl_queue_nblk;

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

  reg [BZ_TAG_W-1:0] ctrl_tail_q;
  reg [BZ_TAG_W-1:0] ctrl_loader_q;
  reg [BZ_TAG_W-1:0] ctrl_ingress_q;
  reg [BZ_TAG_W-1:0] ctrl_retire_q;
  reg [CTRL_REC_W-1:0] ctrl_rec_q[0:BZ_QDEPTH-1];
  reg [BZ_QDEPTH-1:0] ctrl_erased_q;
  reg [BZ_QDEPTH-1:0] ctrl_plane_q;
  reg [CTRL_GBUF_W*BZ_QDEPTH-1:0] ctrl_gbuf_q;

  wire [BZ_TAG_W-1:0] ctrl_level_full;
  wire [CTRL_NCODE_W-1:0] ctrl_ncode;
  wire [BZ_D_CP_W-1:0] ctrl_cp;
  wire [BZ_D_PASS_W-1:0] ctrl_passes;
  wire [BZ_BLK_W-1:0] ctrl_blocks;
  wire [CTRL_NOISE_W-1:0] ctrl_noise;
  reg [BZ_D_CP_W-1:0] ctrl_cp_limit;
  wire ctrl_push_ok;
  wire ctrl_ld_ack;
  wire ctrl_in_ack;
  wire [CTRL_QIDX_W-1:0] ctrl_tail_idx;
  wire [CTRL_QIDX_W-1:0] ctrl_ld_idx;
  wire [CTRL_QIDX_W-1:0] ctrl_in_idx;

  // Occupancy
  assign ctrl_level_full = ctrl_tail_q - ctrl_retire_q;
  assign ctrl_level = ctrl_level_full[CTRL_QUEUE_LEVEL_W-1:0];
  assign ctrl_full = (ctrl_level_full == BZ_QDEPTH[BZ_TAG_W-1:0]);

  // Range check of the staged descriptor
  assign ctrl_ncode = ctrl_push_desc[BZ_D_NCODE_LSB+:CTRL_NCODE_W];
  assign ctrl_cp = ctrl_push_desc[BZ_D_CP_LSB+:BZ_D_CP_W];
  assign ctrl_passes = ctrl_push_desc[BZ_D_PASS_LSB+:BZ_D_PASS_W];
  assign ctrl_blocks = ctrl_push_desc[BZ_D_NBLK_LSB+:BZ_BLK_W];
  assign ctrl_noise = ctrl_push_desc[BZ_D_NOISE_LSB+:CTRL_NOISE_W];

  always @(*) begin
    case (ctrl_ncode)
      BZ_N64:  ctrl_cp_limit = 9'd32;
      BZ_N128: ctrl_cp_limit = 9'd64;
      default: ctrl_cp_limit = 9'd128;
    endcase
  end

  assign ctrl_desc_bad = (ctrl_ncode > BZ_N256) ||
                         (ctrl_cp > ctrl_cp_limit) ||
                         (ctrl_passes == {BZ_D_PASS_W{1'b0}}) ||
                         (ctrl_passes > BZ_NPASS_MAX[BZ_D_PASS_W-1:0]) ||
                         (ctrl_blocks == {BZ_BLK_W{1'b0}}) ||
                         (ctrl_blocks > BZ_NBLK_MAX[BZ_BLK_W-1:0]) ||
                         (ctrl_noise == {CTRL_NOISE_W{1'b0}});

  // A retire in the same cycle does not make room for the push
  assign ctrl_push_reject = ctrl_push_req && (ctrl_full || ctrl_desc_bad);
  assign ctrl_push_ok = ctrl_push_req && !ctrl_full && !ctrl_desc_bad;

  // Cursor moves
  assign ctrl_ld_valid = (ctrl_loader_q != ctrl_tail_q);
  assign ctrl_in_valid = (ctrl_ingress_q != ctrl_loader_q);
  assign ctrl_ld_ack = chan_ld_done && ctrl_ld_valid;
  assign ctrl_in_ack = mf_in_done && ctrl_in_valid;
  assign ctrl_retire_ack = seq_rt_done && (ctrl_retire_q != ctrl_ingress_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_tail_q <= {BZ_TAG_W{1'b0}};
      ctrl_loader_q <= {BZ_TAG_W{1'b0}};
      ctrl_ingress_q <= {BZ_TAG_W{1'b0}};
      ctrl_retire_q <= {BZ_TAG_W{1'b0}};
    end else begin
      if (ctrl_push_ok) begin
        ctrl_tail_q <= ctrl_tail_q + 1'b1;
      end
      if (ctrl_ld_ack) begin
        ctrl_loader_q <= ctrl_loader_q + 1'b1;
      end
      if (ctrl_in_ack) begin
        ctrl_ingress_q <= ctrl_ingress_q + 1'b1;
      end
      if (ctrl_retire_ack) begin
        ctrl_retire_q <= ctrl_retire_q + 1'b1;
      end
    end
  end

  // Entries
  assign ctrl_tail_idx = ctrl_tail_q[CTRL_QIDX_W-1:0];
  assign ctrl_ld_idx   = ctrl_loader_q[CTRL_QIDX_W-1:0];
  assign ctrl_in_idx   = ctrl_ingress_q[CTRL_QIDX_W-1:0];

  always @(posedge clk) begin
    if (ctrl_push_ok) begin
      ctrl_rec_q[ctrl_tail_idx] <= ctrl_push_desc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_erased_q <= {BZ_QDEPTH{1'b0}};
      ctrl_plane_q  <= {BZ_QDEPTH{1'b0}};
      ctrl_gbuf_q   <= {(CTRL_GBUF_W * BZ_QDEPTH) {1'b0}};
    end else if (ctrl_ld_ack) begin
      ctrl_erased_q[ctrl_ld_idx] <= chan_ld_erased;
      ctrl_plane_q[ctrl_ld_idx] <= chan_ld_plane;
      ctrl_gbuf_q[CTRL_GBUF_W*ctrl_ld_idx+:CTRL_GBUF_W] <= chan_ld_gbuf;
    end
  end

  // Loader and ingress views
  assign ctrl_ld_desc = {ctrl_loader_q, ctrl_rec_q[ctrl_ld_idx]};
  assign ctrl_in_desc = {ctrl_ingress_q, ctrl_rec_q[ctrl_in_idx]};
  assign ctrl_in_erased = ctrl_erased_q[ctrl_in_idx];
  assign ctrl_in_plane = ctrl_plane_q[ctrl_in_idx];
  assign ctrl_in_gbuf = ctrl_gbuf_q[CTRL_GBUF_W*ctrl_in_idx+:CTRL_GBUF_W];

  // User mask of a queued slot, by the low bits of its tag
  assign ctrl_look_mask = ctrl_rec_q[ctrl_look_idx][BZ_D_MASK_LSB+:BZ_NUSR];

  // Block count of every entry, by ring index
  genvar gq;

  generate
    for (gq = 0; gq < BZ_QDEPTH; gq = gq + 1) begin : g_nblk
      assign ctrl_queue_nblk[gq*BZ_BLK_W+:BZ_BLK_W] = ctrl_rec_q[gq][BZ_D_NBLK_LSB+:BZ_BLK_W];
    end
  endgenerate

  assign ctrl_tail_tag = ctrl_tail_q;
  assign ctrl_retire_tag = ctrl_retire_q;

endmodule
