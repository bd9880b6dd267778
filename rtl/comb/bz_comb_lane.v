// One radio-unit stream of the combiner: skew FIFO, frame position and
// header classification. A header at the head is compared with the loader
// and ingress cursors, and a z header's block with the block count of the
// queued slot that its tag names. Frames that are behind either cursor, or
// carry an unknown kind or block, are discarded through TLAST by the lane
// itself. The combiner pops the others in lockstep or asks the lane to drop
// them.
module bz_comb_lane (
    clk,
    rst_n,
    s_tvalid,
    s_tready,
    s_tdata,
    s_tlast,
    lane_ld_open,
    lane_ld_tag,
    lane_in_open,
    lane_in_tag,
    lane_in_blk,
    lane_tail_tag,
    lane_queue_nblk,
    lane_pop,
    lane_drop,
    lane_g_hit,
    lane_g_past,
    lane_z_hit,
    lane_z_past,
    lane_head,
    lane_pay_valid,
    lane_data,
    lane_last,
    lane_bad,
    lane_discarding
);

  `include "bz_defs.vh"
  `include "bz_comb.vh"

  input wire clk;
  input wire rst_n;
  input wire s_tvalid;
  output wire s_tready;
  input wire [BZ_RU_W-1:0] s_tdata;
  input wire s_tlast;
  input wire lane_ld_open;
  input wire [BZ_TAG_W-1:0] lane_ld_tag;
  input wire lane_in_open;
  input wire [BZ_TAG_W-1:0] lane_in_tag;
  input wire [BZ_BLK_W-1:0] lane_in_blk;
  input wire [BZ_TAG_W-1:0] lane_tail_tag;
  input wire [BZ_QDEPTH*BZ_BLK_W-1:0] lane_queue_nblk;
  input wire lane_pop;
  input wire lane_drop;
  output wire lane_g_hit;
  output wire lane_g_past;
  output wire lane_z_hit;
  output wire lane_z_past;
  output wire lane_head;
  output wire lane_pay_valid;
  output wire [BZ_RU_W-1:0] lane_data;
  output wire lane_last;
  output wire lane_bad;
  output wire lane_discarding;

  // Skew FIFO
  wire lane_fifo_in_ready;
  wire lane_fifo_out_valid;
  wire [COMB_BEAT_W-1:0] lane_fifo_out_data;
  wire lane_head_pop;
  wire lane_fifo_read;

  // verilator lint_off UNUSEDSIGNAL
  // Valid and ready tell all the lane needs of the FIFO
  wire [COMB_FIFO_AW:0] lane_fifo_level;
  // verilator lint_on UNUSEDSIGNAL

  // Ready opens one edge after the reset release, from a flop so that no path
  // runs from rst_n to the port
  reg lane_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_live_q <= 1'b0;
    end else begin
      lane_live_q <= 1'b1;
    end
  end

  assign s_tready = lane_live_q && lane_fifo_in_ready;

  bz_fifo #(
      .WIDTH (COMB_BEAT_W),
      .DEPTH (COMB_FIFO_DEPTH),
      .ADDR_W(COMB_FIFO_AW)
  ) u_skew_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(s_tvalid && s_tready),
      .fifo_in_ready(lane_fifo_in_ready),
      .fifo_in_data({s_tlast, s_tdata}),
      .fifo_out_valid(lane_fifo_out_valid),
      .fifo_out_ready(lane_fifo_read),
      .fifo_out_data(lane_fifo_out_data),
      .fifo_level(lane_fifo_level)
  );

  // Head register. The header checks and the lockstep decision start from
  // flops here rather than behind the FIFO's read multiplexer, which kept the
  // block-context write from closing at 480 MHz.
  reg lane_head_valid_q;
  reg lane_head_last_q;
  reg [BZ_RU_W-1:0] lane_head_q;

  assign lane_fifo_read = lane_fifo_out_valid && (!lane_head_valid_q || lane_head_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_head_valid_q <= 1'b0;
    end else if (!lane_head_valid_q || lane_head_pop) begin
      lane_head_valid_q <= lane_fifo_out_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_head_last_q <= 1'b0;
    end else if (lane_fifo_read) begin
      lane_head_last_q <= lane_fifo_out_data[COMB_BEAT_W-1];
    end
  end

  always @(posedge clk) begin
    if (lane_fifo_read) begin
      lane_head_q <= lane_fifo_out_data[BZ_RU_W-1:0];
    end
  end

  assign lane_data = lane_head_q;
  assign lane_last = lane_head_last_q;

  // Frame position
  reg  lane_in_frame_q;
  reg  lane_discard_q;

  wire lane_hdr = lane_head_valid_q && !lane_in_frame_q && !lane_discard_q;
  assign lane_pay_valid = lane_head_valid_q && lane_in_frame_q && !lane_discard_q;

  // Header fields
  wire [COMB_KIND_W-1:0] lane_kind = lane_data[COMB_KIND_W-1:0];
  wire [BZ_TAG_W-1:0] lane_tag = lane_data[BZ_RU_TAG_LSB+:BZ_TAG_W];
  wire [BZ_BLK_W-1:0] lane_blk = lane_data[BZ_RU_BLK_LSB+:BZ_BLK_W];

  wire lane_kind_g = (lane_kind == BZ_RU_KIND_G);
  wire lane_kind_z = (lane_kind == BZ_RU_KIND_Z);

  // Tags compare modulo 16: 0 equal, 1 to 7 ahead, 8 to 15 behind
  wire [BZ_TAG_W-1:0] lane_ld_diff = lane_tag - lane_ld_tag;
  wire [BZ_TAG_W-1:0] lane_in_diff = lane_tag - lane_in_tag;
  wire lane_ld_equal = (lane_ld_diff == {BZ_TAG_W{1'b0}});
  wire lane_ld_behind = lane_ld_diff[BZ_TAG_W-1];
  wire lane_ld_ahead = !lane_ld_equal && !lane_ld_behind;
  wire lane_in_equal = (lane_in_diff == {BZ_TAG_W{1'b0}});
  wire lane_in_behind = lane_in_diff[BZ_TAG_W-1];
  wire lane_in_ahead = !lane_in_equal && !lane_in_behind;

  // Block count of the slot that the tag names. The tail is one past the
  // newest slot, and every entry up to four behind it still holds its own
  // slot's record. Older tags are behind the ingress cursor and stale anyway.
  wire [BZ_TAG_W-1:0] lane_tail_diff = lane_tail_tag - lane_tag;
  wire lane_queued = (lane_tail_diff != {BZ_TAG_W{1'b0}}) &&
      (lane_tail_diff <= BZ_QDEPTH[BZ_TAG_W-1:0]);
  wire [BZ_BLK_W-1:0] lane_tag_nblk = lane_queue_nblk[lane_tag[COMB_QIDX_W-1:0]*BZ_BLK_W+:BZ_BLK_W];
  wire lane_blk_valid = (lane_blk < lane_tag_nblk);

  // Classification against the cursors. A z header with a block beyond its
  // slot's count is a framing error before it can count as a later frame.
  wire lane_g_stale = lane_kind_g && lane_ld_behind;
  wire lane_z_stale = lane_kind_z && (lane_in_behind ||
      (lane_in_equal && (lane_blk < lane_in_blk)));
  wire lane_z_bad = lane_kind_z && !lane_z_stale && lane_queued && !lane_blk_valid;
  wire lane_kind_bad = !lane_kind_g && !lane_kind_z;

  assign lane_g_hit = lane_hdr && lane_kind_g && lane_ld_open && lane_ld_equal;
  assign lane_g_past = lane_hdr && lane_ld_open &&
      ((lane_kind_g && lane_ld_ahead) || (lane_kind_z && !lane_ld_behind && !lane_z_bad));
  assign lane_z_hit = lane_hdr && lane_kind_z && lane_in_open && lane_in_equal &&
      (lane_blk == lane_in_blk);
  // A G frame of a later slot follows every z frame of the ingress slot
  assign lane_z_past = lane_hdr && lane_in_open && ((lane_kind_g && lane_in_ahead) ||
      (lane_kind_z && !lane_z_bad && (lane_in_ahead || (lane_in_equal && (lane_blk > lane_in_blk)))));
  assign lane_head = lane_hdr;

  assign lane_bad = lane_hdr && (lane_kind_bad || lane_z_bad);

  wire lane_self_drop = lane_hdr && (lane_g_stale || lane_z_stale || lane_kind_bad || lane_z_bad);

  // A drop that meets the popped TLAST has nothing left to discard
  wire lane_drop_set = (lane_drop && !(lane_pop && lane_last)) || lane_self_drop;
  wire lane_discard_pop = lane_discard_q && lane_head_valid_q;

  assign lane_head_pop = lane_pop || lane_discard_pop;
  assign lane_discarding = lane_discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_in_frame_q <= 1'b0;
      lane_discard_q  <= 1'b0;
    end else begin
      if (lane_head_pop) begin
        lane_in_frame_q <= !lane_last;
      end
      if (lane_discard_pop && lane_last) begin
        lane_discard_q <= 1'b0;
      end else if (lane_drop_set) begin
        lane_discard_q <= 1'b1;
      end
    end
  end

endmodule
