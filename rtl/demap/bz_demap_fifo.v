// LLR FIFO. Up to two beats a cycle are gathered in a staging register into
// four-beat words, which go round a ring of single-port RAM. A two-word output
// buffer then feeds the AXI4-Stream master one beat at a time. A full word is
// written in the cycle after it forms and writes win over reads, which still
// get at least every other cycle, more than the one read per four beats needed.
// The ring is a 256-word bank and a 64-word bank, so both map onto macros and
// the FIFO holds more than the roughly 1,040 beats a full-load final pass reserves.
module bz_demap_fifo (
    clk,
    rst_n,
    ff_in_valid,
    ff_in_beat0,
    ff_in_beat1,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tdata,
    m_llr_tid,
    m_llr_tuser,
    m_llr_tlast
);
  `include "bz_defs.vh"
  `include "bz_demap.vh"

  localparam integer LAST_WORD = DM_FIFO_WORDS - 1;
  localparam [DM_FIFO_ADDR_W-1:0] LAST_ADDR = LAST_WORD[DM_FIFO_ADDR_W-1:0];
  localparam [DM_FIFO_ADDR_W-1:0] EXTRA_BASE = DM_FIFO_MAIN_WORDS[DM_FIFO_ADDR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [1:0] ff_in_valid;
  input wire [DM_BEAT_W-1:0] ff_in_beat0;
  input wire [DM_BEAT_W-1:0] ff_in_beat1;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output wire [BZ_LLR_DATA_W-1:0] m_llr_tdata;
  output wire [BZ_LLR_TID_W-1:0] m_llr_tid;
  output wire [BZ_LLR_TUSER_W-1:0] m_llr_tuser;
  output wire m_llr_tlast;

  // Write staging
  reg [DM_BEAT_W-1:0] ff_stage_q[0:DM_BEATS_PER_WORD-1];
  reg [1:0] ff_stage_cnt_q;
  reg [DM_WORD_W-1:0] ff_word_q;
  reg ff_word_valid_q;

  wire [1:0] ff_in_count = {1'b0, ff_in_valid[0]} + {1'b0, ff_in_valid[1]};
  wire [DM_BEAT_W-1:0] ff_first = ff_in_valid[0] ? ff_in_beat0 : ff_in_beat1;
  wire [2:0] ff_pos0 = {1'b0, ff_stage_cnt_q};
  wire [2:0] ff_pos1 = {1'b0, ff_stage_cnt_q} + 3'd1;
  wire [2:0] ff_total = {1'b0, ff_stage_cnt_q} + {1'b0, ff_in_count};
  wire ff_complete = ff_total[2];
  reg [DM_BEAT_W-1:0] ff_next[0:DM_BEATS_PER_WORD-1];

  // RAM and its pointers
  reg [DM_FIFO_ADDR_W-1:0] ff_wr_ptr_q;
  reg [DM_FIFO_ADDR_W-1:0] ff_rd_ptr_q;
  reg [DM_FIFO_ADDR_W:0] ff_words_q;
  reg ff_rd_pend_q;
  wire ff_rd_go;
  wire ff_ram_en;
  wire [DM_FIFO_ADDR_W-1:0] ff_ram_addr;
  wire ff_ram_extra = (ff_ram_addr >= EXTRA_BASE);
  // The extra bank starts at a multiple of its size, so it takes the low address bits
  wire [DM_FIFO_EXTRA_ADDR_W-1:0] ff_extra_addr = ff_ram_addr[DM_FIFO_EXTRA_ADDR_W-1:0];
  reg ff_rd_extra_q;
  wire [DM_WORD_W-1:0] ff_main_rdata;
  wire [DM_WORD_W-1:0] ff_extra_rdata;
  wire [DM_WORD_W-1:0] ff_ram_rdata = ff_rd_extra_q ? ff_extra_rdata : ff_main_rdata;

  // Output buffer
  reg [DM_WORD_W-1:0] ff_out_q[0:1];
  reg [1:0] ff_out_valid_q;
  reg ff_out_rd_q;
  reg ff_out_wr_q;
  reg [1:0] ff_out_beat_q;
  wire [DM_WORD_W-1:0] ff_out_word = ff_out_q[ff_out_rd_q];
  wire [DM_BEAT_W-1:0] ff_out_beat = ff_out_word[ff_out_beat_q*DM_BEAT_W+:DM_BEAT_W];
  wire ff_pop = m_llr_tvalid && m_llr_tready;
  wire [1:0] ff_out_busy = {1'b0, ff_out_valid_q[0]} + {1'b0, ff_out_valid_q[1]} + {1'b0, ff_rd_pend_q};

  integer i;

  // Staging: place up to two beats, hand a full word on
  always @(*) begin
    for (i = 0; i < DM_BEATS_PER_WORD; i = i + 1) begin
      if (ff_in_count != 2'd0 && ff_pos0 == i[2:0]) begin
        ff_next[i] = ff_first;
      end else if (ff_in_count == 2'd2 && ff_pos1 == i[2:0]) begin
        ff_next[i] = ff_in_beat1;
      end else begin
        ff_next[i] = ff_stage_q[i];
      end
    end
  end

  always @(posedge clk) begin
    if (ff_complete) begin
      ff_word_q <= {ff_next[3], ff_next[2], ff_next[1], ff_next[0]};
      ff_stage_q[0] <= ff_in_beat1;
    end else begin
      for (i = 0; i < DM_BEATS_PER_WORD; i = i + 1) begin
        ff_stage_q[i] <= ff_next[i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_stage_cnt_q  <= 2'd0;
      ff_word_valid_q <= 1'b0;
    end else begin
      ff_stage_cnt_q  <= ff_total[1:0];
      ff_word_valid_q <= ff_complete;
    end
  end

  // RAM port, the staged word first
  assign ff_rd_go = !ff_word_valid_q && (ff_words_q != {(DM_FIFO_ADDR_W + 1) {1'b0}}) && (ff_out_busy < 2'd2);
  assign ff_ram_en = ff_word_valid_q || ff_rd_go;
  assign ff_ram_addr = ff_word_valid_q ? ff_wr_ptr_q : ff_rd_ptr_q;

  bz_ram_sp #(
      .WIDTH (DM_WORD_W),
      .DEPTH (DM_FIFO_MAIN_WORDS),
      .ADDR_W(DM_FIFO_MAIN_ADDR_W)
  ) u_ram_main (
      .clk(clk),
      .ram_en(ff_ram_en && !ff_ram_extra),
      .ram_we(ff_word_valid_q),
      .ram_addr(ff_ram_addr[DM_FIFO_MAIN_ADDR_W-1:0]),
      .ram_wdata(ff_word_q),
      .ram_rdata(ff_main_rdata)
  );

  bz_ram_sp #(
      .WIDTH (DM_WORD_W),
      .DEPTH (DM_FIFO_EXTRA_WORDS),
      .ADDR_W(DM_FIFO_EXTRA_ADDR_W)
  ) u_ram_extra (
      .clk(clk),
      .ram_en(ff_ram_en && ff_ram_extra),
      .ram_we(ff_word_valid_q),
      .ram_addr(ff_extra_addr),
      .ram_wdata(ff_word_q),
      .ram_rdata(ff_extra_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_wr_ptr_q <= {DM_FIFO_ADDR_W{1'b0}};
      ff_rd_ptr_q <= {DM_FIFO_ADDR_W{1'b0}};
      ff_words_q <= {(DM_FIFO_ADDR_W + 1) {1'b0}};
      ff_rd_pend_q <= 1'b0;
      ff_rd_extra_q <= 1'b0;
    end else begin
      if (ff_word_valid_q) begin
        ff_wr_ptr_q <= (ff_wr_ptr_q == LAST_ADDR) ? {DM_FIFO_ADDR_W{1'b0}} : ff_wr_ptr_q + 1'b1;
      end
      if (ff_rd_go) begin
        ff_rd_ptr_q <= (ff_rd_ptr_q == LAST_ADDR) ? {DM_FIFO_ADDR_W{1'b0}} : ff_rd_ptr_q + 1'b1;
      end
      if (ff_word_valid_q) begin
        ff_words_q <= ff_words_q + 1'b1;
      end else if (ff_rd_go) begin
        ff_words_q <= ff_words_q - 1'b1;
      end
      ff_rd_pend_q <= ff_rd_go;
      if (ff_rd_go) begin
        ff_rd_extra_q <= ff_ram_extra;
      end
    end
  end

  // Output buffer, two words
  always @(posedge clk) begin
    if (ff_rd_pend_q) begin
      ff_out_q[ff_out_wr_q] <= ff_ram_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_out_valid_q <= 2'b00;
      ff_out_rd_q    <= 1'b0;
      ff_out_wr_q    <= 1'b0;
      ff_out_beat_q  <= 2'd0;
    end else begin
      if (ff_rd_pend_q) begin
        ff_out_valid_q[ff_out_wr_q] <= 1'b1;
        ff_out_wr_q <= !ff_out_wr_q;
      end
      if (ff_pop) begin
        ff_out_beat_q <= ff_out_beat_q + 1'b1;
        if (ff_out_beat_q == 2'd3) begin
          ff_out_valid_q[ff_out_rd_q] <= 1'b0;
          ff_out_rd_q <= !ff_out_rd_q;
        end
      end
    end
  end

  assign m_llr_tvalid = ff_out_valid_q[ff_out_rd_q];
  assign {m_llr_tlast, m_llr_tuser, m_llr_tid, m_llr_tdata} = ff_out_beat;

endmodule
