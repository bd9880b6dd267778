// Formal harness of the descriptor queue
module bz_ctrl_queue_fv (
    input logic clk,
    input logic rst_n,
    input logic push_req,
    input logic [57:0] push_desc,
    input logic [1:0] look_idx,
    input logic ld_done,
    input logic ld_erased,
    input logic ld_plane,
    input logic [1:0] ld_gbuf,
    input logic in_done,
    input logic rt_done,
    input logic track_arm
);

  `include "bz_defs.vh"
  `include "bz_ctrl.vh"

  logic push_reject;
  logic retire_ack;
  logic [BZ_TAG_W-1:0] tail_tag;
  logic [BZ_TAG_W-1:0] retire_tag;
  logic [CTRL_QUEUE_LEVEL_W-1:0] level;
  logic full;
  logic [BZ_NUSR-1:0] look_mask;
  logic ld_valid;
  logic [BZ_DESC_W-1:0] ld_desc;
  logic in_valid;
  logic [BZ_DESC_W-1:0] in_desc;
  logic in_erased;
  logic in_plane;
  logic [CTRL_GBUF_W-1:0] in_gbuf;

  // The neighbours are left free: every done may pulse at any time
  bz_ctrl_queue dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_push_req(push_req),
      .ctrl_push_desc(push_desc),
      .ctrl_push_reject(push_reject),
      .ctrl_retire_ack(retire_ack),
      .ctrl_tail_tag(tail_tag),
      .ctrl_retire_tag(retire_tag),
      .ctrl_level(level),
      .ctrl_full(full),
      .ctrl_look_idx(look_idx),
      .ctrl_look_mask(look_mask),
      .ctrl_ld_valid(ld_valid),
      .ctrl_ld_desc(ld_desc),
      .chan_ld_done(ld_done),
      .chan_ld_erased(ld_erased),
      .chan_ld_plane(ld_plane),
      .chan_ld_gbuf(ld_gbuf),
      .ctrl_in_valid(in_valid),
      .ctrl_in_desc(in_desc),
      .ctrl_in_erased(in_erased),
      .ctrl_in_plane(in_plane),
      .ctrl_in_gbuf(in_gbuf),
      .mf_in_done(in_done),
      .seq_rt_done(rt_done)
  );

  logic [BZ_TAG_W-1:0] loader;
  logic [BZ_TAG_W-1:0] ingress;
  logic [BZ_TAG_W-1:0] dist_tail;
  logic [BZ_TAG_W-1:0] dist_loader;
  logic [BZ_TAG_W-1:0] dist_ingress;

  assign loader = dut.ctrl_loader_q;
  assign ingress = dut.ctrl_ingress_q;
  assign dist_tail = tail_tag - retire_tag;
  assign dist_loader = loader - retire_tag;
  assign dist_ingress = ingress - retire_tag;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Previous cycle
  logic past_ok = 1'b0;
  logic past_push_req;
  logic past_push_reject;
  logic past_full;
  logic past_ld_done;
  logic past_in_done;
  logic past_rt_done;
  logic [BZ_TAG_W-1:0] past_tail;
  logic [BZ_TAG_W-1:0] past_loader;
  logic [BZ_TAG_W-1:0] past_ingress;
  logic [BZ_TAG_W-1:0] past_retire;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_push_req <= push_req;
    past_push_reject <= push_reject;
    past_full <= full;
    past_ld_done <= ld_done;
    past_in_done <= in_done;
    past_rt_done <= rt_done;
    past_tail <= tail_tag;
    past_loader <= loader;
    past_ingress <= ingress;
    past_retire <= retire_tag;
  end

  wire stepped = past_ok && rst_n;

  // Tracked entry: one push, chosen by the solver, and its slot tag
  logic track_live = 1'b0;
  logic [BZ_TAG_W-1:0] track_tag;
  logic [CTRL_REC_W-1:0] track_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_live <= 1'b0;
    end else if (!track_live && track_arm && push_req && !push_reject) begin
      track_live <= 1'b1;
      track_tag  <= tail_tag;
      track_desc <= push_desc;
    end else if (track_live && retire_ack && retire_tag == track_tag) begin
      track_live <= 1'b0;
    end
  end

  wire [BZ_TAG_W-1:0] dist_track = track_tag - retire_tag;

  always_comb begin
    if (rst_n) begin
      // Cursor order and level
      a_order: assert (dist_ingress <= dist_loader && dist_loader <= dist_tail);
      a_depth: assert (dist_tail <= BZ_QDEPTH);
      a_level: assert ({1'b0, level} == dist_tail && full == (dist_tail == BZ_QDEPTH));
      a_ld_valid: assert (ld_valid == (loader != tail_tag));
      a_in_valid: assert (in_valid == (ingress != loader));
      a_retire_ack: assert (!retire_ack || retire_tag != ingress);
      a_ld_tag: assert (ld_desc[BZ_D_TAG_LSB+:BZ_TAG_W] == loader);
      a_in_tag: assert (in_desc[BZ_D_TAG_LSB+:BZ_TAG_W] == ingress);
      a_full_reject: assert (!(push_req && full) || push_reject);

      // The tracked entry stays queued and intact until it retires
      if (track_live) begin
        a_track_queued: assert (dist_track < dist_tail);
        if (ld_valid && loader == track_tag) begin
          a_track_ld: assert (ld_desc[CTRL_REC_W-1:0] == track_desc);
        end
        if (in_valid && ingress == track_tag) begin
          a_track_in: assert (in_desc[CTRL_REC_W-1:0] == track_desc);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stepped) begin
      // Tags advance by one, and only on an accepted push or a done
      a_tail_step: assert (tail_tag == past_tail + (past_push_req && !past_push_reject));
      a_full_hold: assert (!(past_push_req && past_full) || tail_tag == past_tail);
      a_loader_step: assert (loader == past_loader || (past_ld_done && loader == past_loader + 1'b1));
      a_ingress_step: assert (ingress == past_ingress || (past_in_done && ingress == past_ingress + 1'b1));
      a_retire_step: assert (retire_tag == past_retire || (past_rt_done && retire_tag == past_retire + 1'b1));
    end
  end

endmodule
