// H planes of both pairs and their three ports. Each plane is eight one-port
// banks, bank j holding antenna 8g + j of row (k, g). The loader writes a whole
// row at once and reserves the plane in the cycle of the write, the antennas
// unit reads the plane in use and is always granted, and the power unit reads
// the plane being prepared in any cycle without a reservation. The grant is
// offered from the reservation alone, so it does not wait for a request. The
// two readers never share a pair, because a pair is in use only after its
// preparation has ended. Requests are decoded into registers of each bank,
// because a request bit would otherwise drive the pins of 40 macros, so a bank
// is accessed the cycle after the request and its word reaches the port the
// cycle after that.
module bz_pc_load_hram (
    clk,
    rst_n,
    hram_resv,
    hram_wr_go,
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
  input wire hram_resv;
  input wire hram_wr_go;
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

  // Power unit grant. A reservation holds back the power unit's read of
  // either plane, which costs it one cycle in eight at most.
  assign ld_h_gnt = !hram_resv;

  // The select and bank flops clear synchronously from a flop of this unit's
  // own, so rst_n does not have to reach the macros within a cycle
  reg hram_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hram_live_q <= 1'b0;
    end else begin
      hram_live_q <= 1'b1;
    end
  end

  // Read plane of each port, two cycles after its request
  reg hram_pow_pair_q;
  reg hram_ant_pair_q;
  reg [PC_NGRP-1:0] hram_pow_sel_q;
  reg [PC_NGRP-1:0] hram_ant_sel_q;

  always @(posedge clk) begin
    if (!hram_live_q) begin
      hram_pow_pair_q <= 1'b0;
      hram_ant_pair_q <= 1'b0;
      hram_pow_sel_q  <= {PC_NGRP{1'b0}};
      hram_ant_sel_q  <= {PC_NGRP{1'b0}};
    end else begin
      hram_pow_pair_q <= pow_h_pair;
      hram_ant_pair_q <= ant_h_pair;
      hram_pow_sel_q  <= {PC_NGRP{hram_pow_pair_q}};
      hram_ant_sel_q  <= {PC_NGRP{hram_ant_pair_q}};
    end
  end

  // Row written, registered at the macro inputs so that the data pins of
  // both planes are driven by flops of their own and not by the row register
  // that also feeds the Gram engine
  reg [PC_HROW_W-1:0] hram_row_q;

  always @(posedge clk) begin
    if (hram_wr_go) begin
      hram_row_q <= hram_wr_row;
    end
  end

  // Planes
  wire [PC_HROW_W-1:0] hram_rdata[0:PC_NPAIR-1];

  generate
    for (gp = 0; gp < PC_NPAIR; gp = gp + 1) begin : g_plane
      wire plane_wr = hram_wr_go && (hram_wr_pair == gp);
      wire plane_ant = ant_h_req && (ant_h_pair == gp);
      wire plane_pow = pow_h_req && ld_h_gnt && (pow_h_pair == gp);
      wire [PC_HADDR_W-1:0] plane_addr = plane_wr ? hram_wr_addr :
          plane_ant ? ant_h_addr : pow_h_addr;

      for (gb = 0; gb < PC_NGRP; gb = gb + 1) begin : g_bank
        (* keep *) reg bank_en_q;
        (* keep *) reg bank_we_q;
        (* keep *) reg [PC_HADDR_W-1:0] bank_addr_q;

        always @(posedge clk) begin
          if (!hram_live_q) begin
            bank_en_q <= 1'b0;
            bank_we_q <= 1'b0;
          end else begin
            bank_en_q <= plane_wr || plane_ant || plane_pow;
            bank_we_q <= plane_wr;
          end
        end

        always @(posedge clk) begin
          bank_addr_q <= plane_addr;
        end

        bz_ram_sp #(
            .WIDTH (PC_HWORD_W),
            .DEPTH (HRAM_DEPTH),
            .ADDR_W(PC_HADDR_W)
        ) u_bank (
            .clk      (clk),
            .ram_en   (bank_en_q),
            .ram_we   (bank_we_q),
            .ram_addr (bank_addr_q),
            .ram_wdata(hram_row_q[gb*PC_HWORD_W+:PC_HWORD_W]),
            .ram_rdata(hram_rdata[gp][gb*PC_HWORD_W+:PC_HWORD_W])
        );
      end
    end

    // Port words, bank by bank
    for (gb = 0; gb < PC_NGRP; gb = gb + 1) begin : g_port
      always @(*) begin
        ld_h_pow_rdata[gb*PC_HWORD_W+:PC_HWORD_W] = hram_pow_sel_q[gb] ?
            hram_rdata[1][gb*PC_HWORD_W+:PC_HWORD_W] : hram_rdata[0][gb*PC_HWORD_W+:PC_HWORD_W];
        ld_h_ant_rdata[gb*PC_HWORD_W+:PC_HWORD_W] = hram_ant_sel_q[gb] ?
            hram_rdata[1][gb*PC_HWORD_W+:PC_HWORD_W] : hram_rdata[0][gb*PC_HWORD_W+:PC_HWORD_W];
      end
    end
  endgenerate

endmodule
