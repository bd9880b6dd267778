// Assertions on the output unit's token, output RAM ownership and channel stream
module bz_ce_out_chk (
    clk,
    rst_n,
    dft_tok_valid,
    dft_tok_rec,
    out_tok_ready,
    dft_out_wr_en,
    ram_rd_en,
    ram_rd_addr,
    out_ram_release,
    skid_push,
    skid_in_ready,
    m_chn_tvalid,
    m_chn_tready,
    m_chn_tdata,
    m_chn_tuser,
    m_chn_tlast,
    out_slot_done
);

  `include "bz_ce_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic dft_tok_valid;
  input logic [CE_REC_W-1:0] dft_tok_rec;
  input logic out_tok_ready;
  input logic dft_out_wr_en;
  input logic ram_rd_en;
  input logic [CE_OUT_ADDR_W-1:0] ram_rd_addr;
  input logic out_ram_release;
  input logic skid_push;
  input logic skid_in_ready;
  input logic m_chn_tvalid;
  input logic m_chn_tready;
  input logic [CE_AXIS_W-1:0] m_chn_tdata;
  input logic [CE_CHN_TUSER_W-1:0] m_chn_tuser;
  input logic m_chn_tlast;
  input logic out_slot_done;

  localparam int PKT_DEPTH = 4;

  // Bits of a beat that carry an estimate
  function automatic logic [CE_AXIS_W-1:0] used_bits();
    logic [CE_AXIS_W-1:0] bits;
    bits = '0;
    for (int lane = 0; lane < CE_NLANE; lane++) begin
      bits[lane*CE_LANE_W+:CE_EST_W] = '1;
      bits[lane*CE_LANE_W+CE_LANE_W/2+:CE_EST_W] = '1;
    end
    return bits;
  endfunction

  logic take;
  logic beat;
  logic erased_take;
  logic [CE_OUT_ADDR_W:0] take_beats;
  logic own_q;
  logic release_due_q;
  logic [CE_OUT_ADDR_W:0] rd_next_q;
  logic [CE_OUT_ADDR_W:0] own_beats_q;

  // Expected packets, in token order
  logic [CE_OUT_ADDR_W:0] pkt_len_q[PKT_DEPTH];
  logic [CE_TAG_W-1:0] pkt_tag_q[PKT_DEPTH];
  logic pkt_erased_q[PKT_DEPTH];
  logic [1:0] pkt_wr_q;
  logic [1:0] pkt_rd_q;
  logic [2:0] pkt_count_q;
  logic [CE_OUT_ADDR_W:0] beat_q;

  assign take = dft_tok_valid && out_tok_ready;
  assign beat = m_chn_tvalid && m_chn_tready;
  assign erased_take = dft_tok_rec[CE_REC_ERASED_BIT];
  assign take_beats = erased_take ? (CE_OUT_ADDR_W + 1)'(1) :
      (CE_OUT_ADDR_W + 1)'(64 * 64) << dft_tok_rec[CE_REC_NCODE_LSB+:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= 1'b0;
      release_due_q <= 1'b0;
      rd_next_q <= '0;
      own_beats_q <= '0;
      pkt_wr_q <= '0;
      pkt_rd_q <= '0;
      pkt_count_q <= '0;
      beat_q <= '0;
    end else begin
      if (take) begin
        own_q <= !erased_take;
        release_due_q <= 1'b1;
        rd_next_q <= '0;
        own_beats_q <= take_beats;
      end else begin
        if (out_ram_release) begin
          own_q <= 1'b0;
          release_due_q <= 1'b0;
        end
        if (ram_rd_en) begin
          rd_next_q <= rd_next_q + 1'b1;
        end
      end
      if (take) begin
        pkt_len_q[pkt_wr_q] <= take_beats;
        pkt_tag_q[pkt_wr_q] <= dft_tok_rec[CE_REC_TAG_LSB+:CE_TAG_W];
        pkt_erased_q[pkt_wr_q] <= erased_take;
        pkt_wr_q <= pkt_wr_q + 1'b1;
      end
      if (beat && m_chn_tlast) begin
        pkt_rd_q <= pkt_rd_q + 1'b1;
        beat_q   <= '0;
      end else if (beat) begin
        beat_q <= beat_q + 1'b1;
      end
      pkt_count_q <= pkt_count_q + (take ? 3'd1 : 3'd0) - ((beat && m_chn_tlast) ? 3'd1 : 3'd0);
    end
  end

  // Token
  a_tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dft_tok_valid && !out_tok_ready |=> dft_tok_valid && $stable(
      dft_tok_rec
  ));

  a_take_released :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !own_q && !release_due_q);

  a_pkt_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> pkt_count_q < 3'(PKT_DEPTH));

  // Output RAM
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(dft_out_wr_en && ram_rd_en));

  a_ram_write_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) dft_out_wr_en |-> !own_q);

  a_ram_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en |-> own_q);

  a_ram_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en |-> {1'b0, ram_rd_addr} == rd_next_q && rd_next_q < own_beats_q);

  a_release_due :
  assert property (@(posedge clk) disable iff (!rst_n) out_ram_release |-> release_due_q);

  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_ram_release && own_q |-> rd_next_q == own_beats_q);

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) skid_push |-> skid_in_ready);

  // Channel stream
  a_chn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_chn_tvalid && !m_chn_tready |=> m_chn_tvalid && $stable(
      m_chn_tdata
  ) && $stable(
      m_chn_tuser
  ) && $stable(
      m_chn_tlast
  ));

  a_chn_pad_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_chn_tvalid |-> (m_chn_tdata & ~used_bits()) == '0);

  a_chn_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_chn_tvalid |-> pkt_count_q != '0);

  a_chn_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_chn_tvalid |-> m_chn_tuser == pkt_tag_q[pkt_rd_q]);

  a_chn_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_chn_tvalid |-> m_chn_tlast == (beat_q == pkt_len_q[pkt_rd_q] - 1'b1));

  a_chn_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_chn_tvalid && pkt_erased_q[pkt_rd_q] |-> m_chn_tdata == '0);

  a_slot_done :
  assert property (@(posedge clk) disable iff (!rst_n) out_slot_done == $past(beat && m_chn_tlast));

endmodule

bind bz_ce_out bz_ce_out_chk u_bz_ce_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dft_tok_valid(dft_tok_valid),
    .dft_tok_rec(dft_tok_rec),
    .out_tok_ready(out_tok_ready),
    .dft_out_wr_en(dft_out_wr_en),
    .ram_rd_en(out_rd),
    .ram_rd_addr(out_addr_q),
    .out_ram_release(out_ram_release),
    .skid_push(out_skid_push),
    .skid_in_ready(out_skid_in_ready),
    .m_chn_tvalid(m_chn_tvalid),
    .m_chn_tready(m_chn_tready),
    .m_chn_tdata(m_chn_tdata),
    .m_chn_tuser(m_chn_tuser),
    .m_chn_tlast(m_chn_tlast),
    .out_slot_done(out_slot_done)
);
