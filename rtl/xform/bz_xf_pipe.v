// One transform direction: eight elastic radix-2 stages in radix-2^2 pairs,
// each pair followed by a scale and twiddle stage, two lanes sharing control.
// The DFT runs the delays 128 down to 1 and the IDFT 1 up to 128. Shorter
// frames bypass the stages at the end (DFT) or at the start (IDFT), so the lone
// radix-2 stage of N = 128 comes last in the DFT and first in the IDFT.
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
    xf_pipe_out_first,
    xf_pipe_busy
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
  output wire xf_pipe_busy;

  localparam integer NSTAGE = 8;
  localparam integer MW = BZ_MANT_W;

  // log2 N
  wire [3:0] xf_pipe_nlog = (xf_pipe_ncode == BZ_N64) ? 4'd6 : (xf_pipe_ncode == BZ_N128) ? 4'd7 : 4'd8;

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
      if (INVERSE != 0) begin : g_inv_cfg
        assign bypass = (STAGE_IDX + xf_pipe_nlog < 4'd8);
        assign log2d  = STAGE_IDX[XF_LOG2D_W-1:0] + xf_pipe_nlog[XF_LOG2D_W-1:0];
      end else begin : g_fwd_cfg
        assign bypass = (STAGE_IDX >= xf_pipe_nlog);
        assign log2d  = xf_pipe_nlog[XF_LOG2D_W-1:0] - 3'd1 - STAGE_IDX[XF_LOG2D_W-1:0];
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

        // The forward twiddle belongs to this stage's block length, the
        // inverse one to the next stage's
        if (INVERSE != 0) begin : g_inv_post
          assign xf_post_mode = bypass ? XF_POST_BYPASS :
              (stage == NSTAGE - 1) ? XF_POST_SCALE : XF_POST_SCALE_TW;
          assign xf_post_log2d = log2d + 1'b1;
        end else begin : g_fwd_post
          assign xf_post_mode = bypass ? XF_POST_BYPASS :
              (log2d != {XF_LOG2D_W{1'b0}}) ? XF_POST_SCALE_TW : XF_POST_SCALE;
          assign xf_post_log2d = log2d;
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
  assign xf_pipe_busy = (|xf_stage_busy) || (|xf_post_busy);

endmodule
