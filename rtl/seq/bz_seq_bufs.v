// z, xbar and sbar block buffers with their port muxes. Addresses arrive with
// the part of a split buffer in their upper bits.
module bz_seq_bufs (
    clk,
    rst_n,
    mf_z_wr_en,
    mf_z_wr_buf,
    mf_z_wr_addr,
    mf_z_wr_data,
    bf_z_rd_en,
    bf_z_rd_buf,
    bf_z_rd_addr,
    bf_z_rd_data,
    xf_xb_wr_en,
    bf_xb_wr_buf,
    bf_xb_wr_addr,
    xf_xb_wr_data,
    bf_xb_rd_en,
    bf_xb_rd_buf,
    bf_xb_rd_addr,
    bf_xb_rd_data,
    dm_sb_rd_en,
    bf_sb_rd_buf,
    dm_sb_rd_bank,
    bf_sb_rd_addr,
    seq_sb_rd_data,
    dm_sb_wr_en,
    bf_sb_wr_buf,
    dm_sb_wr_bank,
    bf_sb_wr_addr,
    dm_sb_wr_data
);
  `include "bz_defs.vh"

  localparam integer ADDR_W = BZ_LOG2NMAX;
  localparam integer SB_W = BZ_Z_W / 2;
  localparam integer NSBANK = 2 * BZ_NSBUF;

  input wire clk;
  input wire rst_n;
  input wire mf_z_wr_en;
  input wire [1:0] mf_z_wr_buf;
  input wire [ADDR_W-1:0] mf_z_wr_addr;
  input wire [BZ_Z_W-1:0] mf_z_wr_data;
  input wire bf_z_rd_en;
  input wire [1:0] bf_z_rd_buf;
  input wire [ADDR_W-1:0] bf_z_rd_addr;
  output wire [BZ_Z_W-1:0] bf_z_rd_data;
  input wire xf_xb_wr_en;
  input wire bf_xb_wr_buf;
  input wire [ADDR_W-1:0] bf_xb_wr_addr;
  input wire [BZ_Z_W-1:0] xf_xb_wr_data;
  input wire bf_xb_rd_en;
  input wire bf_xb_rd_buf;
  input wire [ADDR_W-1:0] bf_xb_rd_addr;
  output wire [BZ_Z_W-1:0] bf_xb_rd_data;
  input wire dm_sb_rd_en;
  input wire [1:0] bf_sb_rd_buf;
  input wire dm_sb_rd_bank;
  input wire [ADDR_W-1:0] bf_sb_rd_addr;
  output wire [SB_W-1:0] seq_sb_rd_data;
  input wire dm_sb_wr_en;
  input wire [1:0] bf_sb_wr_buf;
  input wire dm_sb_wr_bank;
  input wire [ADDR_W-1:0] bf_sb_wr_addr;
  input wire [SB_W-1:0] dm_sb_wr_data;

  wire [BZ_Z_W-1:0] bf_z_q[0:BZ_NZBUF-1];
  wire [BZ_Z_W-1:0] bf_xb_q[0:BZ_NXBUF-1];
  wire [SB_W-1:0] bf_sb_q[0:NSBANK-1];
  reg [1:0] bf_z_sel_q;
  reg bf_xb_sel_q;
  reg [2:0] bf_sb_sel_q;
  reg [SB_W-1:0] bf_sb_rd;
  integer i;

  // Read data selects, one cycle behind the reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_z_sel_q  <= 2'd0;
      bf_xb_sel_q <= 1'b0;
      bf_sb_sel_q <= 3'd0;
    end else begin
      if (bf_z_rd_en) begin
        bf_z_sel_q <= bf_z_rd_buf;
      end
      if (bf_xb_rd_en) begin
        bf_xb_sel_q <= bf_xb_rd_buf;
      end
      if (dm_sb_rd_en) begin
        bf_sb_sel_q <= {bf_sb_rd_buf, dm_sb_rd_bank};
      end
    end
  end

  assign bf_z_rd_data  = bf_z_q[bf_z_sel_q];
  assign bf_xb_rd_data = bf_xb_q[bf_xb_sel_q];

  // Six banks behind a three-bit select, so the two unused codes read zero
  always @(*) begin
    bf_sb_rd = {SB_W{1'b0}};
    for (i = 0; i < NSBANK; i = i + 1) begin
      if (bf_sb_sel_q == i[2:0]) begin
        bf_sb_rd = bf_sb_q[i];
      end
    end
  end

  assign seq_sb_rd_data = bf_sb_rd;

  // z buffers: the MF fills a buffer before the solver reads it, so one port is enough
  genvar g;
  generate
    for (g = 0; g < BZ_NZBUF; g = g + 1) begin : g_z
      wire bf_wr = mf_z_wr_en && (mf_z_wr_buf == g);
      wire bf_rd = bf_z_rd_en && (bf_z_rd_buf == g);

      bz_ram_sp #(
          .WIDTH (BZ_Z_W),
          .DEPTH (BZ_NMAX),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bf_wr || bf_rd),
          .ram_we   (bf_wr),
          .ram_addr (bf_wr ? mf_z_wr_addr : bf_z_rd_addr),
          .ram_wdata(mf_z_wr_data),
          .ram_rdata(bf_z_q[g])
      );
    end

    // xbar buffers: the solver chases the DFT, and the DFT writes one block's part
    // while the solver reads another's, so they take the two-port wrapper
    for (g = 0; g < BZ_NXBUF; g = g + 1) begin : g_xb
      bz_ram_dp #(
          .WIDTH (BZ_Z_W),
          .DEPTH (BZ_NMAX),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk        (clk),
          .ram_wr_en  (xf_xb_wr_en && (bf_xb_wr_buf == g)),
          .ram_wr_addr(bf_xb_wr_addr),
          .ram_wr_data(xf_xb_wr_data),
          .ram_rd_en  (bf_xb_rd_en && (bf_xb_rd_buf == g)),
          .ram_rd_addr(bf_xb_rd_addr),
          .ram_rd_data(bf_xb_q[g])
      );
    end

    // sbar banks, index 2 * buffer + bank. The demapper never reads and writes one
    // bank in the same cycle, whatever the handles, so parts can share a bank.
    for (g = 0; g < NSBANK; g = g + 1) begin : g_sb
      wire bf_wr = dm_sb_wr_en && ({bf_sb_wr_buf, dm_sb_wr_bank} == g);
      wire bf_rd = dm_sb_rd_en && ({bf_sb_rd_buf, dm_sb_rd_bank} == g);

      bz_ram_sp #(
          .WIDTH (SB_W),
          .DEPTH (BZ_NMAX),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bf_wr || bf_rd),
          .ram_we   (bf_wr),
          .ram_addr (bf_wr ? bf_sb_wr_addr : bf_sb_rd_addr),
          .ram_wdata(dm_sb_wr_data),
          .ram_rdata(bf_sb_q[g])
      );
    end
  endgenerate

endmodule
