// One-port RAM wrapper
// Arrays of up to FLOP_MAX_BITS are built from flops. Larger ones are tiled
// from the PDK's one-port macros: the word is split over macro columns of one
// depth family and the depth over banks, with a registered bank select for the
// read. The macros change their output on write and idle cycles, so a hold
// register keeps the last read word until the next read.
module bz_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

  localparam integer FLOP_MAX_BITS = 4096;

  // Macro depth of a word count: 64, 256 (split up to four banks) or 2048
  function integer family_depth;
    input integer depth;
    begin
      if (depth <= 64) begin
        family_depth = 64;
      end else if (depth <= 1024) begin
        family_depth = 256;
      end else begin
        family_depth = 2048;
      end
    end
  endfunction

  // Macro widths of a family, widest first, 0 past the last
  function integer family_width;
    input integer depth;
    input integer index;
    begin
      family_width = 0;
      case (depth)
        64: begin
          case (index)
            0: family_width = 256;
            1: family_width = 28;
            2: family_width = 25;
            default: family_width = 0;
          endcase
        end
        256: begin
          case (index)
            0: family_width = 256;
            1: family_width = 128;
            2: family_width = 64;
            3: family_width = 32;
            default: family_width = 0;
          endcase
        end
        default: begin
          if (index == 0) begin
            family_width = 39;
          end
        end
      endcase
    end
  endfunction

  // Narrowest macro of the family at least this wide
  function integer fit_width;
    input integer depth;
    input integer bits;
    integer index;
    begin
      fit_width = family_width(depth, 0);
      for (index = 1; index < 4; index = index + 1) begin
        if (family_width(depth, index) >= bits) begin
          fit_width = family_width(depth, index);
        end
      end
    end
  endfunction

  // Widest macro of the family no wider than this, 0 if none
  function integer floor_width;
    input integer depth;
    input integer bits;
    integer index;
    begin
      floor_width = 0;
      for (index = 3; index >= 0; index = index - 1) begin
        if (family_width(depth, index) != 0 && family_width(depth, index) <= bits) begin
          floor_width = family_width(depth, index);
        end
      end
    end
  endfunction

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
        if (ram_en) begin
          if (ram_we) begin
            mem_q[ram_addr] <= ram_wdata;
          end else begin
            ram_rdata <= mem_q[ram_addr];
          end
        end
      end

    end else begin : g_macro
      localparam integer MACRO_DEPTH = family_depth(DEPTH);
      localparam integer MACRO_AW = clog2(MACRO_DEPTH);
      localparam integer NBANK = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer BANK_W = clog2(NBANK);
      localparam integer SEL_W = (BANK_W > 0) ? BANK_W : 1;
      localparam integer FULL_AW = MACRO_AW + BANK_W;

      // Column plan: as many of the widest macro as fit, then the rest in the
      // narrowest macro that holds it. Where that would leave over a quarter
      // of it unused and two narrower macros cover the rest in fewer bits,
      // we take those instead (132 bits at depth 256 take 128 + 32, not 256).
      localparam integer MAIN_W = family_width(MACRO_DEPTH, 0);
      localparam integer NMAIN = WIDTH / MAIN_W;
      localparam integer REST = WIDTH - NMAIN * MAIN_W;
      localparam integer REST_FIT = (REST > 0) ? fit_width(MACRO_DEPTH, REST) : 0;
      localparam integer REST_FLOOR = floor_width(MACRO_DEPTH, REST);
      localparam integer REST_LOW_W = (REST > REST_FLOOR) ? fit_width(
          MACRO_DEPTH, REST - REST_FLOOR
      ) : 0;
      localparam SPLIT_REST = (4 * (REST_FIT - REST) > REST_FIT) && (REST_FLOOR > 0) &&
          (REST_FLOOR + REST_LOW_W < REST_FIT);
      localparam integer TAIL1_W = SPLIT_REST ? REST_FLOOR : REST_FIT;
      localparam integer TAIL2_W = SPLIT_REST ? REST_LOW_W : 0;
      localparam integer NCOL = NMAIN + ((TAIL1_W > 0) ? 1 : 0) + ((TAIL2_W > 0) ? 1 : 0);
      localparam integer COVER_W = NMAIN * MAIN_W + TAIL1_W + TAIL2_W;

      wire [FULL_AW-1:0] addr_full;
      wire [SEL_W-1:0] bank_sel;
      wire [COVER_W-1:0] wdata_full;
      // verilator lint_off UNUSEDSIGNAL  // macro bits past WIDTH are padding
      wire [NBANK*COVER_W-1:0] bank_rdata;
      // verilator lint_on UNUSEDSIGNAL
      reg rd_q;
      reg [WIDTH-1:0] hold_q;
      wire [WIDTH-1:0] rd_word;

      // Address and write word at macro size
      if (ADDR_W >= FULL_AW) begin : g_addr_cut
        assign addr_full = ram_addr[FULL_AW-1:0];
      end else begin : g_addr_ext
        assign addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, ram_addr};
      end

      if (NBANK > 1) begin : g_bank_sel
        assign bank_sel = addr_full[FULL_AW-1:MACRO_AW];
      end else begin : g_one_bank
        assign bank_sel = 1'b0;
      end

      if (COVER_W > WIDTH) begin : g_wdata_pad
        assign wdata_full = {{(COVER_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_wdata
        assign wdata_full = ram_wdata;
      end

      // Macro array
      genvar bank;
      genvar col;
      for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_bank
        localparam [SEL_W-1:0] BANK_ID = bank;
        wire bank_ce = ram_en && (bank_sel == BANK_ID);

        for (col = 0; col < NCOL; col = col + 1) begin : g_col
          localparam integer COL_W = (col < NMAIN) ? MAIN_W : (col == NMAIN) ? TAIL1_W : TAIL2_W;
          localparam integer COL_LSB = (col <= NMAIN) ? col * MAIN_W : NMAIN * MAIN_W + TAIL1_W;
          localparam integer OUT_LSB = bank * COVER_W + COL_LSB;

          if (MACRO_DEPTH == 2048) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end else if (MACRO_DEPTH == 256 && COL_W == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end else if (MACRO_DEPTH == 256 && COL_W == 128) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end else if (MACRO_DEPTH == 256 && COL_W == 64) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end else if (MACRO_DEPTH == 256) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end else if (COL_W == 256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end else if (COL_W == 28) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end else begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (ram_we),
                .addr_in(addr_full[MACRO_AW-1:0]),
                .wd_in  (wdata_full[COL_LSB+:COL_W]),
                .rd_out (bank_rdata[OUT_LSB+:COL_W])
            );
          end
        end
      end

      // Read select and hold
      always @(posedge clk) begin
        rd_q <= ram_en && !ram_we;
      end

      if (NBANK > 1) begin : g_rd_mux
        reg [SEL_W-1:0] rd_bank_q;

        always @(posedge clk) begin
          if (ram_en && !ram_we) begin
            rd_bank_q <= bank_sel;
          end
        end

        assign rd_word = bank_rdata[rd_bank_q*COVER_W+:WIDTH];
      end else begin : g_rd_direct
        assign rd_word = bank_rdata[WIDTH-1:0];
      end

      always @(posedge clk) begin
        if (rd_q) begin
          hold_q <= rd_word;
        end
      end

      always @* begin
        ram_rdata = rd_q ? rd_word : hold_q;
      end
    end
  endgenerate

endmodule
