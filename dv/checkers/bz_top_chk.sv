// Port checker of bz_central_top

module bz_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         irq,
    input logic         s_ant_tvalid,
    input logic         s_ant_tready,
    input logic [255:0] s_ant_tdata,
    input logic [  7:0] s_ant_tuser,
    input logic         s_ant_tlast,
    input logic         s_chn_tvalid,
    input logic         s_chn_tready,
    input logic [255:0] s_chn_tdata,
    input logic [  3:0] s_chn_tuser,
    input logic         s_chn_tlast,
    input logic         m_llr_tvalid,
    input logic         m_llr_tready,
    input logic [ 63:0] m_llr_tdata,
    input logic [  2:0] m_llr_tid,
    input logic [  8:0] m_llr_tuser,
    input logic         m_llr_tlast
);

  localparam int NumUsers = 8;

  int failures = 0;

  function automatic void report(input string text);
    failures++;
    $error("[chk] %s", text);
  endfunction

  // Internal reset and edge R. We rebuild the synchronizer's two flops here
  // instead of taking them from the design, because the gate-level runs bind
  // this checker to a netlist that keeps only the ports. They start low, so
  // the tracking state below is held in reset from the first edge even where
  // a random start would leave it running until edge A.
  logic rst_meta_q = 1'b0;
  logic rst_q = 1'b0;
  logic released;

  always_ff @(posedge clk) begin
    rst_meta_q <= rst_n;
    rst_q <= rst_meta_q;
  end

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) released <= 1'b0;
    else released <= 1'b1;
  end

  // nothing ready or valid from just after A until R, pready from R on
  a_ready_in_reset :
  assert property (@(posedge clk) !released |-> !pready && !s_ant_tready && !s_chn_tready)
  else report("ready high between edges A and R");

  a_llr_valid_in_reset :
  assert property (@(posedge clk) !released |-> !m_llr_tvalid)
  else report("m_llr_tvalid high between edges A and R");

  a_irq_in_reset :
  assert property (@(posedge clk) !released |-> !irq)
  else report("irq high between edges A and R");

  a_pready_after_release :
  assert property (@(posedge clk) released |-> pready)
  else report("pready low after edge R");

  // APB response
  a_unknown_free :
  assert property (@(posedge clk) disable iff (!released) !$isunknown(
      {pready, pslverr, irq, s_ant_tready, s_chn_tready, m_llr_tvalid}
  ))
  else report("control output unknown");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!released)
      psel && penable && pready && !pwrite |-> !$isunknown(
      prdata
  ))
  else report($sformatf("unknown read data at 0x%03h", paddr));

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!released)
      psel && penable && pready && !pwrite && pslverr |-> prdata == 32'h0)
  else report($sformatf("PSLVERR read of 0x%03h returns %08h", paddr, prdata));

  // LLR stream held while stalled
  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_q)
      m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(
      m_llr_tdata
  ) && $stable(
      m_llr_tid
  ) && $stable(
      m_llr_tuser
  ) && $stable(
      m_llr_tlast
  ))
  else report("LLR beat changed while stalled");

  a_llr_known :
  assert property (@(posedge clk) disable iff (!rst_q) m_llr_tvalid |-> !$isunknown(
      {m_llr_tdata, m_llr_tid, m_llr_tuser, m_llr_tlast}
  ))
  else report("unknown LLR beat");

  // testbench sources keep the stream rules too
  a_ant_stable :
  assert property (@(posedge clk) disable iff (!rst_q)
      s_ant_tvalid && !s_ant_tready |=> s_ant_tvalid && $stable(
      s_ant_tdata
  ) && $stable(
      s_ant_tuser
  ) && $stable(
      s_ant_tlast
  ))
  else report("antenna beat changed while stalled");

  a_chn_stable :
  assert property (@(posedge clk) disable iff (!rst_q)
      s_chn_tvalid && !s_chn_tready |=> s_chn_tvalid && $stable(
      s_chn_tdata
  ) && $stable(
      s_chn_tuser
  ) && $stable(
      s_chn_tlast
  ))
  else report("channel beat changed while stalled");

  // user-blocks of the LLR stream
  logic                llr_beat;
  logic [NumUsers-1:0] open_q;
  logic [NumUsers-1:0] closed_q;
  logic [         8:0] open_tuser_q  [NumUsers];
  logic                block_valid_q;
  logic [         8:0] block_tuser_q;
  logic                new_block;
  logic [         3:0] tag_step;
  logic                block_after;

  assign llr_beat = m_llr_tvalid && m_llr_tready;
  assign new_block = !block_valid_q || m_llr_tuser != block_tuser_q;
  assign tag_step = m_llr_tuser[7:4] - block_tuser_q[7:4];
  assign block_after = !block_valid_q ||
      (tag_step == 4'd0 && m_llr_tuser[3:0] > block_tuser_q[3:0]) ||
      (tag_step >= 4'd1 && tag_step <= 4'd7);

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      open_q <= '0;
      closed_q <= '0;
      block_valid_q <= 1'b0;
      block_tuser_q <= '0;
      for (int u = 0; u < NumUsers; u++) open_tuser_q[u] <= '0;
    end else if (llr_beat) begin
      if (new_block) begin
        closed_q <= '0;
        open_q   <= '0;
      end
      block_valid_q <= 1'b1;
      block_tuser_q <= m_llr_tuser;
      open_q[m_llr_tid] <= !m_llr_tlast;
      open_tuser_q[m_llr_tid] <= m_llr_tuser;
      if (m_llr_tlast) closed_q[m_llr_tid] <= 1'b1;
    end
  end

  a_user_block_whole :
  assert property (@(posedge clk) disable iff (!rst_q)
      llr_beat && open_q[m_llr_tid] |-> m_llr_tuser == open_tuser_q[m_llr_tid])
  else report($sformatf("user %0d changed TUSER before TLAST", m_llr_tid));

  a_user_block_once :
  assert property (@(posedge clk) disable iff (!rst_q)
      llr_beat && !new_block |-> !closed_q[m_llr_tid])
  else report($sformatf("user %0d sent a second user-block in block %03h", m_llr_tid, m_llr_tuser));

  a_block_closed :
  assert property (@(posedge clk) disable iff (!rst_q) llr_beat && new_block |-> open_q == '0)
  else report($sformatf("block %03h started with user-blocks %b open", m_llr_tuser, open_q));

  a_block_order :
  assert property (@(posedge clk) disable iff (!rst_q) llr_beat && new_block |-> block_after)
  else report($sformatf("block %03h after block %03h is out of order", m_llr_tuser, block_tuser_q));

  // No stream is ready before the first descriptor is queued
  localparam logic [11:0] DescPush = 12'h020;

  logic pushed_q;

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) pushed_q <= 1'b0;
    else if (psel && penable && pready && pwrite && paddr == DescPush && !pslverr) pushed_q <= 1'b1;
  end

  a_ready_before_push :
  assert property (@(posedge clk) disable iff (!rst_q) !pushed_q |-> !s_ant_tready && !s_chn_tready)
  else report("stream ready before any descriptor was queued");

  // coverage of stream situations
  c_llr_stall :
  cover property (@(posedge clk) disable iff (!rst_q) m_llr_tvalid && !m_llr_tready);
  c_ant_stall :
  cover property (@(posedge clk) disable iff (!rst_q) s_ant_tvalid && !s_ant_tready);
  c_erased_block :
  cover property (@(posedge clk) disable iff (!rst_q) llr_beat && m_llr_tuser[8]);

endmodule

bind bz_central_top bz_top_chk u_top_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .s_ant_tvalid(s_ant_tvalid),
    .s_ant_tready(s_ant_tready),
    .s_ant_tdata (s_ant_tdata),
    .s_ant_tuser (s_ant_tuser),
    .s_ant_tlast (s_ant_tlast),
    .s_chn_tvalid(s_chn_tvalid),
    .s_chn_tready(s_chn_tready),
    .s_chn_tdata (s_chn_tdata),
    .s_chn_tuser (s_chn_tuser),
    .s_chn_tlast (s_chn_tlast),
    .m_llr_tvalid(m_llr_tvalid),
    .m_llr_tready(m_llr_tready),
    .m_llr_tdata (m_llr_tdata),
    .m_llr_tid   (m_llr_tid),
    .m_llr_tuser (m_llr_tuser),
    .m_llr_tlast (m_llr_tlast)
);
