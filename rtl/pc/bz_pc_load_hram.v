// H planes of both pairs and their three ports. Each plane is eight one-port
// banks, bank j holding antenna 8g + j of row (k, g). The loader writes a whole
// row at once and has the plane first, the antennas unit reads the plane in
// use and is always granted, and the power unit reads the plane being
// prepared when neither of the others holds it. Read words leave PC_RD_LAT
// cycles after the request from an output register per port.
module bz_pc_load_hram (
    clk,
    rst_n,
    hram_wr_en,
    hram_wr_pair,
    hram_wr_addr,
    hram_wr_row,
    pow_h_req,
    pow_h_pair,
    pow_h_addr,
    ld_h_gnt,
    ld_h_pow_rdata,
    ant_h_req,
    ant_h_pair,
    ant_h_addr,
    ld_h_ant_rdata
);

  `include "bz_pc_defs.vh"

  localparam integer HRAM_DEPTH = PC_NMAX * PC_NGRP;

  input wire clk;
  input wire rst_n;
  input wire hram_wr_en;
  input wire hram_wr_pair;
  input wire [PC_HADDR_W-1:0] hram_wr_addr;
  input wire [PC_HROW_W-1:0] hram_wr_row;
  input wire pow_h_req;
  input wire pow_h_pair;
  input wire [PC_HADDR_W-1:0] pow_h_addr;
  output wire ld_h_gnt;
  output reg [PC_HROW_W-1:0] ld_h_pow_rdata;
  input wire ant_h_req;
  input wire ant_h_pair;
  input wire [PC_HADDR_W-1:0] ant_h_addr;
  output reg [PC_HROW_W-1:0] ld_h_ant_rdata;

  genvar gp;
  genvar gb;

  // Power unit grant
  wire hram_pow_wr_clash = hram_wr_en && (hram_wr_pair == pow_h_pair);
  wire hram_pow_ant_clash = ant_h_req && (ant_h_pair == pow_h_pair);

  assign ld_h_gnt = pow_h_req && !hram_pow_wr_clash && !hram_pow_ant_clash;

  // Planes
  wire [PC_HROW_W-1:0] hram_rdata[0:PC_NPAIR-1];

  generate
    for (gp = 0; gp < PC_NPAIR; gp = gp + 1) begin : g_plane
      wire plane_wr = hram_wr_en && (hram_wr_pair == gp);
      wire plane_ant = ant_h_req && (ant_h_pair == gp);
      wire plane_pow = ld_h_gnt && (pow_h_pair == gp);
      wire [PC_HADDR_W-1:0] plane_addr = plane_wr ? hram_wr_addr :
          plane_ant ? ant_h_addr : pow_h_addr;

      for (gb = 0; gb < PC_NGRP; gb = gb + 1) begin : g_bank
        bz_ram_sp #(
            .WIDTH (PC_HWORD_W),
            .DEPTH (HRAM_DEPTH),
            .ADDR_W(PC_HADDR_W)
        ) u_bank (
            .clk      (clk),
            .ram_en   (plane_wr || plane_ant || plane_pow),
            .ram_we   (plane_wr),
            .ram_addr (plane_addr),
            .ram_wdata(hram_wr_row[gb*PC_HWORD_W+:PC_HWORD_W]),
            .ram_rdata(hram_rdata[gp][gb*PC_HWORD_W+:PC_HWORD_W])
        );
      end
    end
  endgenerate

  // Read plane of each port, one cycle after its request
  reg hram_pow_rd_q;
  reg hram_pow_pair_q;
  reg hram_ant_rd_q;
  reg hram_ant_pair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hram_pow_rd_q   <= 1'b0;
      hram_pow_pair_q <= 1'b0;
      hram_ant_rd_q   <= 1'b0;
      hram_ant_pair_q <= 1'b0;
    end else begin
      hram_pow_rd_q <= ld_h_gnt;
      hram_ant_rd_q <= ant_h_req;
      if (ld_h_gnt) begin
        hram_pow_pair_q <= pow_h_pair;
      end
      if (ant_h_req) begin
        hram_ant_pair_q <= ant_h_pair;
      end
    end
  end

  always @(posedge clk) begin
    if (hram_pow_rd_q) begin
      ld_h_pow_rdata <= hram_rdata[hram_pow_pair_q];
    end
    if (hram_ant_rd_q) begin
      ld_h_ant_rdata <= hram_rdata[hram_ant_pair_q];
    end
  end

endmodule
