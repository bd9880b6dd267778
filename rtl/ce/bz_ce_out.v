// Output unit. We take a slot token from the DFT phase and read the output RAM
// in beat order (64k + 8g + u), all eight banks at once, into a small skid FIFO
// that feeds the registered m_chn stage. Reads run ahead only as far as the
// FIFO has room for them, so a ready sink gets one beat per cycle. An erased
// slot sends one beat of zeros with TLAST and reads nothing.
module bz_ce_out (
    clk,
    rst_n,
    dft_tok_valid,
    dft_tok_rec,
    out_tok_ready,
    dft_out_wr_en,
    dft_out_wr_addr,
    dft_out_wr_data,
    out_ram_release,
    m_chn_tvalid,
    m_chn_tready,
    m_chn_tdata,
    m_chn_tuser,
    m_chn_tlast,
    out_slot_done
);
  `include "bz_ce_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dft_tok_valid;
  input wire [CE_REC_W-1:0] dft_tok_rec;
  output wire out_tok_ready;
  input wire dft_out_wr_en;
  input wire [CE_OUT_ADDR_W-1:0] dft_out_wr_addr;
  input wire [CE_NLANE*CE_EST_WORD_W-1:0] dft_out_wr_data;
  output reg out_ram_release;
  output reg m_chn_tvalid;
  input wire m_chn_tready;
  output reg [CE_AXIS_W-1:0] m_chn_tdata;
  output reg [CE_CHN_TUSER_W-1:0] m_chn_tuser;
  output reg m_chn_tlast;
  output reg out_slot_done;

  localparam integer SKID_DEPTH = 4;
  localparam integer SKID_ADDR_W = 2;
  localparam integer ROW_W = CE_NLANE * CE_EST_WORD_W;
  localparam integer SKID_W = 1 + CE_TAG_W + ROW_W;
  localparam integer SKID_ROOM_WORDS = SKID_DEPTH - 1;
  localparam [SKID_ADDR_W:0] SKID_ROOM = SKID_ROOM_WORDS[SKID_ADDR_W:0];
  localparam [CE_OUT_ADDR_W-1:0] LAST_RD_64 = 4095;
  localparam [CE_OUT_ADDR_W-1:0] LAST_RD_128 = 8191;
  localparam [CE_OUT_ADDR_W-1:0] LAST_RD_256 = 16383;

  genvar lane;

  // Token and read sequencer
  reg out_busy_q;
  reg out_erase_q;
  reg out_rd_q;
  reg out_rd_last_q;
  reg out_rd_q2;
  reg out_rd_last_q2;
  reg [CE_TAG_W-1:0] out_tag_q;
  reg [CE_OUT_ADDR_W-1:0] out_last_addr_q;
  reg [CE_OUT_ADDR_W-1:0] out_addr_q;

  wire [SKID_ADDR_W:0] out_skid_level;
  // Room is counted before each read, so the FIFO's own ready is only watched
  // by the checker
  // verilator lint_off UNUSEDSIGNAL
  wire out_skid_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire out_skid_out_valid;
  wire [SKID_W-1:0] out_skid_out_data;

  wire out_take = dft_tok_valid && out_tok_ready;
  wire out_take_erased = out_take && dft_tok_rec[CE_REC_ERASED_BIT];
  wire [1:0] out_tok_ncode = dft_tok_rec[CE_REC_NCODE_LSB+:2];

  // Count the reads in flight as taken, ignoring this cycle's pop
  wire [SKID_ADDR_W:0] out_in_flight = {{SKID_ADDR_W{1'b0}}, out_rd_q} +
      {{SKID_ADDR_W{1'b0}}, out_rd_q2};
  wire out_room = (out_skid_level + out_in_flight) <= SKID_ROOM;
  wire out_rd = out_busy_q && out_room;
  wire out_rd_last = out_rd && (out_addr_q == out_last_addr_q);
  wire out_erase_push = out_erase_q && out_room;

  // The next token waits for the last read's request stage, so the tag that
  // goes with the read data is still the old slot's
  assign out_tok_ready = !out_busy_q && !out_erase_q && !out_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy_q <= 1'b0;
      out_erase_q <= 1'b0;
      out_rd_q <= 1'b0;
      out_rd_last_q <= 1'b0;
      out_rd_q2 <= 1'b0;
      out_rd_last_q2 <= 1'b0;
      out_addr_q <= {CE_OUT_ADDR_W{1'b0}};
      out_tag_q <= {CE_TAG_W{1'b0}};
      out_last_addr_q <= {CE_OUT_ADDR_W{1'b0}};
      out_ram_release <= 1'b0;
    end else begin
      if (out_take) begin
        out_busy_q <= !dft_tok_rec[CE_REC_ERASED_BIT];
        out_erase_q <= dft_tok_rec[CE_REC_ERASED_BIT];
        out_addr_q <= {CE_OUT_ADDR_W{1'b0}};
        out_tag_q <= dft_tok_rec[CE_REC_TAG_LSB+:CE_TAG_W];
        out_last_addr_q <= (CE_N256 == out_tok_ncode) ? LAST_RD_256 :
            (CE_N128 == out_tok_ncode) ? LAST_RD_128 : LAST_RD_64;
      end else begin
        if (out_rd) begin
          out_addr_q <= out_addr_q + 1'b1;
        end
        if (out_rd_last) begin
          out_busy_q <= 1'b0;
        end
        if (out_erase_push) begin
          out_erase_q <= 1'b0;
        end
      end
      out_rd_q <= out_rd;
      out_rd_last_q <= out_rd_last;
      out_rd_q2 <= out_rd_q;
      out_rd_last_q2 <= out_rd_last_q;
      // An erased slot reads nothing but still releases the RAM, because the
      // DFT phase waits for one release per token before it takes the next
      out_ram_release <= out_rd_last || out_take_erased;
    end
  end

  // Output RAM, shared with the DFT's write port. Each bank takes its
  // request from registers of its own, because one address net to all 64
  // macros of the RAM misses the clock. Writes and reads pass the same stage,
  // so their order is kept.
  wire out_ram_en = dft_out_wr_en || out_rd;
  wire [CE_OUT_ADDR_W-1:0] out_ram_addr = dft_out_wr_en ? dft_out_wr_addr : out_addr_q;
  wire [ROW_W-1:0] out_rd_data;

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_out_bank
      (* keep *) reg out_bank_en_q;
      (* keep *) reg out_bank_we_q;
      (* keep *) reg [CE_OUT_ADDR_W-1:0] out_bank_addr_q;
      reg [CE_EST_WORD_W-1:0] out_bank_wdata_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_bank_en_q <= 1'b0;
          out_bank_we_q <= 1'b0;
        end else begin
          out_bank_en_q <= out_ram_en;
          out_bank_we_q <= dft_out_wr_en;
        end
      end

      always @(posedge clk) begin
        out_bank_addr_q <= out_ram_addr;
        out_bank_wdata_q <= dft_out_wr_data[lane*CE_EST_WORD_W+:CE_EST_WORD_W];
      end

      bz_ram_sp #(
          .WIDTH (CE_EST_WORD_W),
          .DEPTH (CE_OUT_DEPTH),
          .ADDR_W(CE_OUT_ADDR_W)
      ) u_out_ram (
          .clk      (clk),
          .ram_en   (out_bank_en_q),
          .ram_we   (out_bank_we_q),
          .ram_addr (out_bank_addr_q),
          .ram_wdata(out_bank_wdata_q),
          .ram_rdata(out_rd_data[lane*CE_EST_WORD_W+:CE_EST_WORD_W])
      );
    end
  endgenerate

  // Skid FIFO. A read's data and an erase beat never push in the same cycle,
  // because an erased token is only taken once the last read's data is in.
  wire out_skid_push = out_rd_q2 || out_erase_push;
  wire [SKID_W-1:0] out_skid_in_data = out_rd_q2 ? {out_rd_last_q2, out_tag_q, out_rd_data} :
      {1'b1, out_tag_q, {ROW_W{1'b0}}};
  wire out_load = !m_chn_tvalid || m_chn_tready;

  bz_fifo #(
      .WIDTH (SKID_W),
      .DEPTH (SKID_DEPTH),
      .ADDR_W(SKID_ADDR_W)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_skid_push),
      .fifo_in_ready (out_skid_in_ready),
      .fifo_in_data  (out_skid_in_data),
      .fifo_out_valid(out_skid_out_valid),
      .fifo_out_ready(out_load),
      .fifo_out_data (out_skid_out_data),
      .fifo_level    (out_skid_level)
  );

  // Channel stream register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_chn_tvalid  <= 1'b0;
      out_slot_done <= 1'b0;
    end else begin
      if (out_load) begin
        m_chn_tvalid <= out_skid_out_valid;
      end
      out_slot_done <= m_chn_tvalid && m_chn_tready && m_chn_tlast;
    end
  end

  generate
    for (lane = 0; lane < CE_NLANE; lane = lane + 1) begin : g_chn_lane
      always @(posedge clk) begin
        if (out_load && out_skid_out_valid) begin
          m_chn_tdata[lane*CE_LANE_W+:CE_LANE_W] <= {
            {(CE_LANE_W / 2 - CE_EST_W) {1'b0}},
            out_skid_out_data[lane*CE_EST_WORD_W+CE_EST_W+:CE_EST_W],
            {(CE_LANE_W / 2 - CE_EST_W) {1'b0}},
            out_skid_out_data[lane*CE_EST_WORD_W+:CE_EST_W]
          };
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_chn_tuser <= {CE_TAG_W{1'b0}};
      m_chn_tlast <= 1'b0;
    end else if (out_load && out_skid_out_valid) begin
      m_chn_tuser <= out_skid_out_data[ROW_W+:CE_TAG_W];
      m_chn_tlast <= out_skid_out_data[SKID_W-1];
    end
  end

endmodule
