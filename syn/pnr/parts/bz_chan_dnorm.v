// Layout part: the distributed build's normalize path and G buffers, with the
// combiner's one extra accumulator bit as bz_distributed_top sets it
module bz_chan_dnorm (
    clk,
    rst_n,
    norm_in_valid,
    norm_in_gd,
    norm_in_go,
    norm_in_mask,
    norm_in_k,
    norm_in_gbuf,
    norm_wr_valid,
    seq_g_rd_en,
    seq_g_rd_buf,
    seq_g_rd_addr,
    chan_g_rd_data,
    mf_gexp_rd_en,
    mf_gexp_rd_buf,
    mf_gexp_rd_addr,
    chan_gexp_rd_data
);
  `include "bz_defs.vh"
  `include "bz_chan.vh"

  localparam integer NORM_ACC_W = BZ_GACC_W + 1;
  localparam integer NORM_GD_BUS_W = BZ_NUSR * NORM_ACC_W;
  localparam integer NORM_GO_BUS_W = 2 * BZ_NOFF * NORM_ACC_W;

  input wire clk;
  input wire rst_n;
  input wire norm_in_valid;
  input wire [NORM_GD_BUS_W-1:0] norm_in_gd;
  input wire [NORM_GO_BUS_W-1:0] norm_in_go;
  input wire [BZ_NUSR-1:0] norm_in_mask;
  input wire [CHAN_K_W-1:0] norm_in_k;
  input wire [CHAN_GBUF_W-1:0] norm_in_gbuf;
  output wire norm_wr_valid;
  input wire seq_g_rd_en;
  input wire [CHAN_GBUF_W-1:0] seq_g_rd_buf;
  input wire [CHAN_K_W-1:0] seq_g_rd_addr;
  output wire [BZ_G_W-1:0] chan_g_rd_data;
  input wire mf_gexp_rd_en;
  input wire [CHAN_GBUF_W-1:0] mf_gexp_rd_buf;
  input wire [CHAN_K_W-1:0] mf_gexp_rd_addr;
  output wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;

  bz_chan_norm #(
      .NORM_ACC_W(NORM_ACC_W)
  ) u_norm (
      .clk              (clk),
      .rst_n            (rst_n),
      .norm_in_valid    (norm_in_valid),
      .norm_in_gd       (norm_in_gd),
      .norm_in_go       (norm_in_go),
      .norm_in_mask     (norm_in_mask),
      .norm_in_k        (norm_in_k),
      .norm_in_gbuf     (norm_in_gbuf),
      .norm_wr_valid    (norm_wr_valid),
      .seq_g_rd_en      (seq_g_rd_en),
      .seq_g_rd_buf     (seq_g_rd_buf),
      .seq_g_rd_addr    (seq_g_rd_addr),
      .chan_g_rd_data   (chan_g_rd_data),
      .mf_gexp_rd_en    (mf_gexp_rd_en),
      .mf_gexp_rd_buf   (mf_gexp_rd_buf),
      .mf_gexp_rd_addr  (mf_gexp_rd_addr),
      .chan_gexp_rd_data(chan_gexp_rd_data)
  );

endmodule
