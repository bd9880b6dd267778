// Layout part: the transform's DFT pipeline, which bz_xform never stalls
module bz_xf_dft (
    clk,
    rst_n,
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

  input wire clk;
  input wire rst_n;
  input wire [1:0] xf_pipe_ncode;
  input wire xf_pipe_in_valid;
  input wire [XF_SAMPLE_W-1:0] xf_pipe_in_data;
  input wire [BZ_PT_W-1:0] xf_pipe_in_pt;
  input wire xf_pipe_in_first;
  output wire xf_pipe_out_valid;
  output wire [XF_SAMPLE_W-1:0] xf_pipe_out_data;
  output wire [BZ_PT_W-1:0] xf_pipe_out_pt;
  output wire xf_pipe_out_first;

  bz_xf_pipe #(
      .INVERSE(0)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .xf_pipe_enable   (1'b1),
      .xf_pipe_ncode    (xf_pipe_ncode),
      .xf_pipe_in_valid (xf_pipe_in_valid),
      .xf_pipe_in_data  (xf_pipe_in_data),
      .xf_pipe_in_pt    (xf_pipe_in_pt),
      .xf_pipe_in_first (xf_pipe_in_first),
      .xf_pipe_out_valid(xf_pipe_out_valid),
      .xf_pipe_out_data (xf_pipe_out_data),
      .xf_pipe_out_pt   (xf_pipe_out_pt),
      .xf_pipe_out_first(xf_pipe_out_first)
  );

endmodule
