// One transform direction: eight elastic radix-2 stages in radix-2^2 pairs,
// each pair followed by a scale and twiddle stage, two lanes sharing control.
// The DFT runs the delays 128 down to 1 and the IDFT 1 up to 128. Shorter
// frames bypass the stages at the end (DFT) or at the start (IDFT), so the lone
// radix-2 stage of N = 128 comes last in the DFT and first in the IDFT.
// Every stage keeps its own N and takes the N of the stage before it whenever
// it is empty, so a change of N walks down the pipe behind the last frame of
// the old N. The caller spaces the frames so that none catches up with it.
module bz_xf_pipe (
    clk,
    rst_n,
    xf_pipe_enable,
    xf_pipe_ncode,
    xf_pipe_in_valid,
    xf_pipe_in_data,
    xf_pipe_in_pt,
    xf_pipe_in_first,
    xf_pipe_out_valid,
    xf_pipe_out_data,
    xf_pipe_out_pt,
    xf_pipe_out_first
);
  `include "bz_defs.vh"
  `include "bz_xf.vh"
  parameter integer INVERSE = 0;

  input wire clk;
  input wire rst_n;
  input wire xf_pipe_enable;
  input wire [1:0] xf_pipe_ncode;
  input wire xf_pipe_in_valid;
  input wire [XF_SAMPLE_W-1:0] xf_pipe_in_data;
  input wire [BZ_PT_W-1:0] xf_pipe_in_pt;
  input wire xf_pipe_in_first;
  output wire xf_pipe_out_valid;
  output wire [XF_SAMPLE_W-1:0] xf_pipe_out_data;
  output wire [BZ_PT_W-1:0] xf_pipe_out_pt;
  output wire xf_pipe_out_first;

  localparam integer NSTAGE = 8;
  localparam integer MW = BZ_MANT_W;

  function [3:0] nlog;
    input [1:0] ncode;
    nlog = (ncode == BZ_N64) ? 4'd6 : (ncode == BZ_N128) ? 4'd7 : 4'd8;
  endfunction

  // Stage k reads node k, and the pair ending at stage 2j+1 feeds post j
  // through mid node j
  wire [NSTAGE:0] xf_node_valid;
  wire [XF_WORD_W-1:0] xf_node_data[0:NSTAGE];
  wire [BZ_PT_W-1:0] xf_node_pt[0:NSTAGE];
  wire [NSTAGE:0] xf_node_first;
  wire [NSTAGE/2-1:0] xf_mid_valid;
  wire [XF_WORD_W-1:0] xf_mid_data[0:NSTAGE/2-1];
  wire [BZ_PT_W-1:0] xf_mid_pt[0:NSTAGE/2-1];
  wire [NSTAGE/2-1:0] xf_mid_first;
  wire [NSTAGE-1:0] xf_stage_busy;
  wire [NSTAGE/2-1:0] xf_post_busy;

  // N of each stage and post stage, taken from the one before while empty
  reg [2*NSTAGE-1:0] xf_stage_ncode_q;
  reg [NSTAGE-1:0] xf_post_ncode_q;
  wire [2*NSTAGE-1:0] xf_stage_ncode_up;
  wire [NSTAGE-1:0] xf_post_ncode_up;

  genvar elem;
  generate
    for (elem = 0; elem < NSTAGE; elem = elem + 1) begin : g_ncode
      if (elem == 0) begin : g_first
        assign xf_stage_ncode_up[1:0] = xf_pipe_ncode;
      end else if (elem % 2 == 0) begin : g_after_post
        assign xf_stage_ncode_up[2*elem+:2] = xf_post_ncode_q[elem-2+:2];
      end else begin : g_in_pair
        assign xf_stage_ncode_up[2*elem+:2] = xf_stage_ncode_q[2*elem-2+:2];
      end
      if (elem % 2 == 1) begin : g_post
        assign xf_post_ncode_up[elem-1+:2] = xf_stage_ncode_q[2*elem+:2];
      end
    end
  endgenerate

  integer idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_stage_ncode_q <= {NSTAGE{BZ_N256}};
      xf_post_ncode_q  <= {(NSTAGE / 2) {BZ_N256}};
    end else begin
      for (idx = 0; idx < NSTAGE; idx = idx + 1) begin
        if (!xf_stage_busy[idx]) begin
          xf_stage_ncode_q[2*idx+:2] <= xf_stage_ncode_up[2*idx+:2];
        end
      end
      for (idx = 0; idx < NSTAGE / 2; idx = idx + 1) begin
        if (!xf_post_busy[idx]) begin
          xf_post_ncode_q[2*idx+:2] <= xf_post_ncode_up[2*idx+:2];
        end
      end
    end
  end

  // Sign-extend the 18-bit input parts onto the butterfly width
  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_in
      assign xf_node_data[0][XF_W*part+:XF_W] = {
        {(XF_W - MW) {xf_pipe_in_data[MW*part+MW-1]}}, xf_pipe_in_data[MW*part+:MW]
      };
    end
  endgenerate
  assign xf_node_valid[0] = xf_pipe_in_valid;
  assign xf_node_pt[0] = xf_pipe_in_pt;
  assign xf_node_first[0] = xf_pipe_in_first;

  genvar stage;
  generate
    for (stage = 0; stage < NSTAGE; stage = stage + 1) begin : g_stage
      localparam integer ADDR_W = (INVERSE != 0) ? (2 + stage) : (2 + NSTAGE - 1 - stage);
      localparam integer ROT = (INVERSE != 0) ? ((stage % 2 == 0) ? XF_ROT_DIFF_PJ : XF_ROT_NONE) :
          ((stage % 2 == 1) ? XF_ROT_IN_MJ : XF_ROT_NONE);
      wire bypass;
      wire [XF_LOG2D_W-1:0] log2d;
      wire out_valid;
      wire [XF_WORD_W-1:0] out_data;
      wire [BZ_PT_W-1:0] out_pt;
      wire out_first;

      // Per-channel delay of this stage at the frame's N
      localparam [3:0] STAGE_IDX = stage;
      wire [3:0] stage_nlog = nlog(xf_stage_ncode_q[2*stage+:2]);
      if (INVERSE != 0) begin : g_inv_cfg
        assign bypass = (STAGE_IDX + stage_nlog < 4'd8);
        assign log2d  = STAGE_IDX[XF_LOG2D_W-1:0] + stage_nlog[XF_LOG2D_W-1:0];
      end else begin : g_fwd_cfg
        assign bypass = (STAGE_IDX >= stage_nlog);
        assign log2d  = stage_nlog[XF_LOG2D_W-1:0] - 3'd1 - STAGE_IDX[XF_LOG2D_W-1:0];
      end

      bz_xf_sdf #(
          .ADDR_W(ADDR_W),
          .ROT   (ROT)
      ) u_sdf (
          .clk              (clk),
          .rst_n            (rst_n),
          .xf_sdf_enable    (xf_pipe_enable),
          .xf_sdf_cfg_bypass(bypass),
          .xf_sdf_cfg_log2d (log2d),
          .xf_sdf_in_valid  (xf_node_valid[stage]),
          .xf_sdf_in_data   (xf_node_data[stage]),
          .xf_sdf_in_pt     (xf_node_pt[stage]),
          .xf_sdf_in_first  (xf_node_first[stage]),
          .xf_sdf_out_valid (out_valid),
          .xf_sdf_out_data  (out_data),
          .xf_sdf_out_pt    (out_pt),
          .xf_sdf_out_first (out_first),
          .xf_sdf_busy      (xf_stage_busy[stage])
      );

      if (stage % 2 == 0) begin : g_to_next
        assign xf_node_valid[stage+1] = out_valid;
        assign xf_node_data[stage+1] = out_data;
        assign xf_node_pt[stage+1] = out_pt;
        assign xf_node_first[stage+1] = out_first;
      end else begin : g_to_post
        wire [1:0] xf_post_mode;
        wire [XF_LOG2D_W-1:0] xf_post_log2d;
        wire [3:0] post_nlog = nlog(xf_post_ncode_q[stage-1+:2]);
        wire post_bypass;
        wire [XF_LOG2D_W-1:0] post_stage_log2d;

        // The forward twiddle belongs to this stage's block length, the
        // inverse one to the next stage's
        if (INVERSE != 0) begin : g_inv_post
          assign post_bypass = (STAGE_IDX + post_nlog < 4'd8);
          assign post_stage_log2d = STAGE_IDX[XF_LOG2D_W-1:0] + post_nlog[XF_LOG2D_W-1:0];
          assign xf_post_mode = post_bypass ? XF_POST_BYPASS :
              (stage == NSTAGE - 1) ? XF_POST_SCALE : XF_POST_SCALE_TW;
          assign xf_post_log2d = post_stage_log2d + 1'b1;
        end else begin : g_fwd_post
          assign post_bypass = (STAGE_IDX >= post_nlog);
          assign post_stage_log2d = post_nlog[XF_LOG2D_W-1:0] - 3'd1 - STAGE_IDX[XF_LOG2D_W-1:0];
          assign xf_post_mode = post_bypass ? XF_POST_BYPASS :
              (post_stage_log2d != {XF_LOG2D_W{1'b0}}) ? XF_POST_SCALE_TW : XF_POST_SCALE;
          assign xf_post_log2d = post_stage_log2d;
        end

        assign xf_mid_valid[stage/2] = out_valid;
        assign xf_mid_data[stage/2] = out_data;
        assign xf_mid_pt[stage/2] = out_pt;
        assign xf_mid_first[stage/2] = out_first;

        bz_xf_post #(
            .CONJ  (INVERSE),
            .HAS_TW((stage == NSTAGE - 1) ? 0 : 1)
        ) u_post (
            .clk              (clk),
            .rst_n            (rst_n),
            .xf_post_enable   (xf_pipe_enable),
            .xf_post_cfg_mode (xf_post_mode),
            .xf_post_cfg_log2d(xf_post_log2d),
            .xf_post_in_valid (xf_mid_valid[stage/2]),
            .xf_post_in_data  (xf_mid_data[stage/2]),
            .xf_post_in_pt    (xf_mid_pt[stage/2]),
            .xf_post_in_first (xf_mid_first[stage/2]),
            .xf_post_out_valid(xf_node_valid[stage+1]),
            .xf_post_out_data (xf_node_data[stage+1]),
            .xf_post_out_pt   (xf_node_pt[stage+1]),
            .xf_post_out_first(xf_node_first[stage+1]),
            .xf_post_busy     (xf_post_busy[stage/2])
        );
      end
    end
  endgenerate

  // Output parts back to 18 bits; only the N = 128 forward radix-2 stage can
  // exceed them
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_out
      wire [XF_W-1:0] x = xf_node_data[NSTAGE][XF_W*part+:XF_W];
      wire [XF_W-MW:0] top = x[XF_W-1:MW-1];
      wire fits = (&top) || !(|top);
      assign xf_pipe_out_data[MW*part+:MW] = fits ? x[MW-1:0] : {x[XF_W-1], {(MW - 1) {~x[XF_W-1]}}};
    end
  endgenerate

  assign xf_pipe_out_valid = xf_node_valid[NSTAGE];
  assign xf_pipe_out_pt = xf_node_pt[NSTAGE];
  assign xf_pipe_out_first = xf_node_first[NSTAGE];

endmodule
