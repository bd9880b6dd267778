// Formal harness of the estimator output unit: output RAM ownership, one
// access a cycle, skid FIFO room, one packet end for every token and a stable
// channel stream
module bz_ce_out_fv (
    input logic clk,
    input logic rst_n,
    input logic dft_tok_valid,
    input logic [40:0] dft_tok_rec,
    input logic dft_out_wr_en,
    input logic [13:0] dft_out_wr_addr,
    input logic m_chn_tready
);

  `include "bz_ce_defs.vh"

  logic out_tok_ready;
  logic out_ram_release;
  logic m_chn_tvalid;
  logic [CE_AXIS_W-1:0] m_chn_tdata;
  logic [CE_CHN_TUSER_W-1:0] m_chn_tuser;
  logic m_chn_tlast;
  logic out_slot_done;

  bz_ce_out dut (
      .clk(clk),
      .rst_n(rst_n),
      .dft_tok_valid(dft_tok_valid),
      .dft_tok_rec(dft_tok_rec),
      .out_tok_ready(out_tok_ready),
      .dft_out_wr_en(dft_out_wr_en),
      .dft_out_wr_addr(dft_out_wr_addr),
      .dft_out_wr_data({(CE_NLANE * CE_EST_WORD_W) {1'b0}}),
      .out_ram_release(out_ram_release),
      .m_chn_tvalid(m_chn_tvalid),
      .m_chn_tready(m_chn_tready),
      .m_chn_tdata(m_chn_tdata),
      .m_chn_tuser(m_chn_tuser),
      .m_chn_tlast(m_chn_tlast),
      .out_slot_done(out_slot_done)
  );

  wire take = dft_tok_valid && out_tok_ready;
  wire ram_rd = dut.out_rd;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Output RAM as the DFT phase sees it: every token it hands over waits for
  // one release, and a token that is not erased gives the RAM to this unit
  logic own_q = 1'b0;
  logic release_due_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_q <= 1'b0;
      release_due_q <= 1'b0;
    end else if (take) begin
      own_q <= !dft_tok_rec[CE_REC_ERASED_BIT];
      release_due_q <= 1'b1;
    end else if (out_ram_release) begin
      own_q <= 1'b0;
      release_due_q <= 1'b0;
    end
  end

  // DFT phase rules: it writes and offers only between two releases, and
  // holds its offer
  logic past_ok = 1'b0;
  logic past_offer;
  logic [CE_REC_W-1:0] past_rec;
  logic past_stall;
  logic [CE_AXIS_W-1:0] past_tdata;
  logic [CE_CHN_TUSER_W-1:0] past_tuser;
  logic past_tlast;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_offer <= dft_tok_valid && !out_tok_ready;
    past_rec <= dft_tok_rec;
    past_stall <= m_chn_tvalid && !m_chn_tready;
    past_tdata <= m_chn_tdata;
    past_tuser <= m_chn_tuser;
    past_tlast <= m_chn_tlast;
  end

  wire stepped = past_ok && rst_n;

  always_comb begin
    if (rst_n) begin
      assume (!dft_out_wr_en || !release_due_q);
      assume (!dft_tok_valid || !release_due_q);
      if (stepped && past_offer) begin
        assume (dft_tok_valid && dft_tok_rec == past_rec);
      end
    end
  end

  // Packets owed: one last beat for every token taken, found in the read
  // sequencer, the two stages of the read in flight, the skid FIFO or the channel register
  localparam integer SKID_LAST = 1 + CE_TAG_W + CE_NLANE * CE_EST_WORD_W - 1;

  logic [2:0] owed_q = 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= 3'd0;
    end else begin
      owed_q <= owed_q + 3'(take) - 3'(m_chn_tvalid && m_chn_tready && m_chn_tlast);
    end
  end

  wire [1:0] skid_rd = dut.u_skid.rd_ptr_q;
  wire [2:0] skid_count = dut.u_skid.count_q;
  wire [3:0] skid_last = {
    dut.u_skid.mem_q[skid_rd+2'd3][SKID_LAST],
    dut.u_skid.mem_q[skid_rd+2'd2][SKID_LAST],
    dut.u_skid.mem_q[skid_rd+2'd1][SKID_LAST],
    dut.u_skid.mem_q[skid_rd][SKID_LAST]
  };
  wire [2:0] skid_lasts = 3'(skid_last[0] && skid_count > 0) +
      3'(skid_last[1] && skid_count > 1) + 3'(skid_last[2] && skid_count > 2) +
      3'(skid_last[3] && skid_count > 3);
  wire [2:0] held = 3'(dut.out_busy_q || dut.out_erase_q) + 3'(dut.out_rd_q && dut.out_rd_last_q) +
      3'(dut.out_rd_q2 && dut.out_rd_last_q2) + skid_lasts + 3'(m_chn_tvalid && m_chn_tlast);

  always_comb begin
    if (rst_n) begin
      a_o_packets: assert (owed_q == held);
      a_o_one_token: assert (!(dut.out_busy_q && dut.out_erase_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      a_o_take_free: assert (!take || !release_due_q);
      a_o_read_owned: assert (!ram_rd || own_q);
      a_o_one_access: assert (!(dft_out_wr_en && ram_rd));
      a_o_release_due: assert (!out_ram_release || release_due_q);
      a_o_skid_room: assert (!dut.out_skid_push || dut.out_skid_in_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (stepped && past_stall) begin
      a_o_chn_stable: assert (m_chn_tvalid && m_chn_tdata == past_tdata &&
          m_chn_tuser == past_tuser && m_chn_tlast == past_tlast);
    end
  end

endmodule
