// One-write one-read RAM wrapper
// A read of the address written in the same cycle returns the old word.
// Arrays of up to FLOP_MAX_BITS are built from flops. Larger ones are tiled
// from the PDK's 64-bit register file macros, 64 words deep or in banks of
// 128 with a registered bank select for the read. A hold register keeps the
// last read word while no read is made, because the macro output does not.
module bz_ram_dp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output reg  [ WIDTH-1:0] ram_rd_data
);

  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_W = 64;

  function integer clog2;
    input integer value;
    integer shifted;
    begin
      clog2 = 0;
      for (shifted = value - 1; shifted > 0; shifted = shifted >> 1) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (ram_wr_en) begin
          mem_q[ram_wr_addr] <= ram_wr_data;
        end
      end

      always @(posedge clk) begin
        if (ram_rd_en) begin
          ram_rd_data <= mem_q[ram_rd_addr];
        end
      end

    end else begin : g_macro
      localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
      localparam integer MACRO_AW = clog2(MACRO_DEPTH);
      localparam integer NBANK = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer BANK_W = clog2(NBANK);
      localparam integer SEL_W = (BANK_W > 0) ? BANK_W : 1;
      localparam integer FULL_AW = MACRO_AW + BANK_W;
      localparam integer NCOL = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam integer COVER_W = NCOL * MACRO_W;

      wire [FULL_AW-1:0] wr_addr_full;
      wire [FULL_AW-1:0] rd_addr_full;
      wire [SEL_W-1:0] wr_bank_sel;
      wire [SEL_W-1:0] rd_bank_sel;
      wire [COVER_W-1:0] wr_data_full;
      // verilator lint_off UNUSEDSIGNAL  // macro bits past WIDTH are padding
      wire [NBANK*COVER_W-1:0] bank_rd_data;
      // verilator lint_on UNUSEDSIGNAL
      reg rd_q;
      reg [WIDTH-1:0] hold_q;
      wire [WIDTH-1:0] rd_word;

      // Addresses and write word at macro size
      if (ADDR_W >= FULL_AW) begin : g_addr_cut
        assign wr_addr_full = ram_wr_addr[FULL_AW-1:0];
        assign rd_addr_full = ram_rd_addr[FULL_AW-1:0];
      end else begin : g_addr_ext
        assign wr_addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, ram_wr_addr};
        assign rd_addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, ram_rd_addr};
      end

      if (NBANK > 1) begin : g_bank_sel
        assign wr_bank_sel = wr_addr_full[FULL_AW-1:MACRO_AW];
        assign rd_bank_sel = rd_addr_full[FULL_AW-1:MACRO_AW];
      end else begin : g_one_bank
        assign wr_bank_sel = 1'b0;
        assign rd_bank_sel = 1'b0;
      end

      if (COVER_W > WIDTH) begin : g_wr_data_pad
        assign wr_data_full = {{(COVER_W - WIDTH) {1'b0}}, ram_wr_data};
      end else begin : g_wr_data
        assign wr_data_full = ram_wr_data;
      end

      // Macro array
      genvar bank;
      genvar col;
      for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_bank
        localparam [SEL_W-1:0] BANK_ID = bank;
        wire bank_wen = ram_wr_en && (wr_bank_sel == BANK_ID);
        wire bank_ren = ram_rd_en && (rd_bank_sel == BANK_ID);

        for (col = 0; col < NCOL; col = col + 1) begin : g_col
          localparam integer COL_LSB = col * MACRO_W;
          localparam integer OUT_LSB = bank * COVER_W + COL_LSB;

          if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (bank_wen),
                .waddr_in (wr_addr_full[MACRO_AW-1:0]),
                .wdata_in (wr_data_full[COL_LSB+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (bank_ren),
                .raddr_in (rd_addr_full[MACRO_AW-1:0]),
                .rdata_out(bank_rd_data[OUT_LSB+:MACRO_W])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (bank_wen),
                .waddr_in (wr_addr_full[MACRO_AW-1:0]),
                .wdata_in (wr_data_full[COL_LSB+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (bank_ren),
                .raddr_in (rd_addr_full[MACRO_AW-1:0]),
                .rdata_out(bank_rd_data[OUT_LSB+:MACRO_W])
            );
          end
        end
      end

      // Read select and hold
      always @(posedge clk) begin
        rd_q <= ram_rd_en;
      end

      if (NBANK > 1) begin : g_rd_mux
        reg [SEL_W-1:0] rd_bank_q;

        always @(posedge clk) begin
          if (ram_rd_en) begin
            rd_bank_q <= rd_bank_sel;
          end
        end

        assign rd_word = bank_rd_data[rd_bank_q*COVER_W+:WIDTH];
      end else begin : g_rd_direct
        assign rd_word = bank_rd_data[WIDTH-1:0];
      end

      always @(posedge clk) begin
        if (rd_q) begin
          hold_q <= rd_word;
        end
      end

      always @* begin
        ram_rd_data = rd_q ? rd_word : hold_q;
      end
    end
  endgenerate

endmodule
