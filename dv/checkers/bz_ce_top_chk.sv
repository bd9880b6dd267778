// Port checker of bz_ce_top

module bz_ce_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         irq,
    input logic         s_pil_tvalid,
    input logic         s_pil_tready,
    input logic [255:0] s_pil_tdata,
    input logic [  7:0] s_pil_tuser,
    input logic         s_pil_tlast,
    input logic         m_chn_tvalid,
    input logic         m_chn_tready,
    input logic [255:0] m_chn_tdata,
    input logic [  3:0] m_chn_tuser,
    input logic         m_chn_tlast
);

  `include "bz_ce_regs.vh"

  localparam int NumLanes = 8;
  localparam int LaneWidth = 32;
  localparam int EstimateWidth = 12;

  int failures = 0;

  function automatic void report(input string text);
    failures++;
    $error("[ce chk] %s", text);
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

  // Ports closed from just after A until R
  a_quiet_in_reset :
  assert property (@(posedge clk) !released |-> !pready && !s_pil_tready && !m_chn_tvalid && !irq)
  else
    report($sformatf(
           "between edges A and R: pready %b s_pil_tready %b m_chn_tvalid %b irq %b",
           pready,
           s_pil_tready,
           m_chn_tvalid,
           irq
           ));

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !released |->
      !(s_pil_tvalid && s_pil_tready) && !(m_chn_tvalid && m_chn_tready) && !(psel && penable && pready))
  else report("transfer between edges A and R");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!released) !$isunknown(
      {pready, irq, s_pil_tready, m_chn_tvalid}
  ))
  else report("pready, irq, s_pil_tready or m_chn_tvalid unknown");

  // APB slave
  logic apb_done;
  logic listed;
  logic read_only;

  assign apb_done = psel && penable && pready;

  always_comb begin
    listed = 1'b0;
    read_only = 1'b0;
    case (paddr)
      CE_R_ID, CE_R_QUEUE, CE_R_STATUS: begin
        listed = 1'b1;
        read_only = 1'b1;
      end
      CE_R_DESC_SIZE, CE_R_DESC_ROOT, CE_R_DESC_WIN, CE_R_DESC_PUSH, CE_R_STATUS_POP,
          CE_R_IRQ_STATUS, CE_R_IRQ_ENABLE, CE_R_ERR_DESC, CE_R_ERR_PIL, CE_R_SLOTS_DONE:
      listed = 1'b1;
      default:
      listed = paddr >= CE_R_EST_SAT0 && paddr <= CE_R_EST_SAT0 + 12'h01C && paddr[1:0] == 2'b00;
    endcase
  end

  a_no_wait_states :
  assert property (@(posedge clk) released |-> pready)
  else report("pready low after edge R");

  a_response_known :
  assert property (@(posedge clk) apb_done |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else report($sformatf("unknown APB response at 0x%03h", paddr));

  a_unlisted_error :
  assert property (@(posedge clk) apb_done && !listed |-> pslverr)
  else report($sformatf("access of the unlisted address 0x%03h without PSLVERR", paddr));

  a_error_read_zero :
  assert property (@(posedge clk) apb_done && !pwrite && pslverr |-> prdata == 32'h0)
  else report($sformatf("PSLVERR read of 0x%03h returns %08h", paddr, prdata));

  a_listed_read_ok :
  assert property (@(posedge clk) apb_done && !pwrite && listed |-> !pslverr)
  else report($sformatf("read of 0x%03h returned PSLVERR", paddr));

  // Only a descriptor push can be refused among the listed writes
  a_listed_write_ok :
  assert property (@(posedge clk) apb_done && pwrite && listed && paddr != CE_R_DESC_PUSH |-> !pslverr)
  else report($sformatf("write of 0x%03h returned PSLVERR", paddr));

  a_id_value :
  assert property (@(posedge clk) apb_done && !pwrite && paddr == CE_R_ID |-> prdata == CE_ID_VALUE)
  else report($sformatf("ID reads %08h", prdata));

  // APB master, the testbench side
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_q) psel && !penable |=> psel && penable &&
      $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else report("APB setup phase not followed by its access phase");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_q) psel && penable && !pready |=> psel &&
      penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else report("APB access changed while extended");

  // Channel stream
  logic m_chn_beat;

  assign m_chn_beat = m_chn_tvalid && m_chn_tready;

  a_chn_stable :
  assert property (@(posedge clk) disable iff (!rst_q) m_chn_tvalid && !m_chn_tready |=>
      m_chn_tvalid && $stable(
      m_chn_tdata
  ) && $stable(
      m_chn_tuser
  ) && $stable(
      m_chn_tlast
  ))
  else report("channel beat changed or withdrawn while stalled");

  a_chn_known :
  assert property (@(posedge clk) disable iff (!released) m_chn_tvalid |-> !$isunknown(
      {m_chn_tdata, m_chn_tuser, m_chn_tlast}
  ))
  else report("unknown channel beat");

  logic [NumLanes*LaneWidth-1:0] spare_bits;

  always_comb begin
    spare_bits = '1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      spare_bits[lane*LaneWidth+:EstimateWidth] = '0;
      spare_bits[lane*LaneWidth+16+:EstimateWidth] = '0;
    end
  end

  a_chn_spare_zero :
  assert property (@(posedge clk) disable iff (!released) m_chn_tvalid |->
      (m_chn_tdata & spare_bits) == '0)
  else report("channel beat with a spare bit set");

  // TUSER holds the tag for the whole packet
  logic       chn_open_q;
  logic [3:0] chn_tag_q;

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      chn_open_q <= 1'b0;
      chn_tag_q  <= '0;
    end else if (m_chn_beat) begin
      chn_open_q <= !m_chn_tlast;
      chn_tag_q  <= m_chn_tuser;
    end
  end

  a_chn_tag_held :
  assert property (@(posedge clk) disable iff (!rst_q) m_chn_beat && chn_open_q |->
      m_chn_tuser == chn_tag_q)
  else
    report($sformatf("channel TUSER changed from %0d to %0d inside a packet", chn_tag_q, m_chn_tuser
           ));

  // Pilot stream, the testbench side
  a_pil_stable :
  assert property (@(posedge clk) disable iff (!rst_q) s_pil_tvalid && !s_pil_tready |=>
      s_pil_tvalid && $stable(
      s_pil_tdata
  ) && $stable(
      s_pil_tuser
  ) && $stable(
      s_pil_tlast
  ))
  else report("pilot beat changed or withdrawn while stalled");

  a_pil_valid_known :
  assert property (@(posedge clk) disable iff (!released) !$isunknown(s_pil_tvalid))
  else report("s_pil_tvalid unknown");

  // coverage
  c_chn_stall :
  cover property (@(posedge clk) disable iff (!rst_q) m_chn_tvalid && !m_chn_tready);
  c_pil_stall :
  cover property (@(posedge clk) disable iff (!rst_q) s_pil_tvalid && !s_pil_tready);
  c_erase_packet :
  cover property (@(posedge clk) disable iff (!rst_q) m_chn_beat && m_chn_tlast && !chn_open_q);
  c_push_refused :
  cover property (@(posedge clk) apb_done && pwrite && paddr == CE_R_DESC_PUSH && pslverr);
  c_reset_chn_valid :
  cover property (@(posedge clk) released && m_chn_tvalid ##1 !rst_n);
  c_access_over_release :
  cover property (@(posedge clk) psel && penable && !released ##1 apb_done);

  // The same points counted by hand, because Verilator runs no cover action
  // without its coverage build.
  int   covered           [6];
  logic chn_valid_seen;
  logic early_access_seen;

  always @(posedge clk) begin
    if (rst_q && m_chn_tvalid && !m_chn_tready) covered[0]++;
    if (rst_q && s_pil_tvalid && !s_pil_tready) covered[1]++;
    if (rst_q && m_chn_beat && m_chn_tlast && !chn_open_q) covered[2]++;
    if (apb_done && pwrite && paddr == CE_R_DESC_PUSH && pslverr) covered[3]++;
    if (chn_valid_seen === 1'b1 && !rst_n) covered[4]++;
    if (early_access_seen === 1'b1 && apb_done) covered[5]++;
    chn_valid_seen <= released && m_chn_tvalid;
    early_access_seen <= psel && penable && !released;
  end

  function automatic void report_coverage(input string case_name);
    $display(
        "[cover] case %s: c_chn_stall %0d c_pil_stall %0d c_erase_packet %0d c_push_refused %0d c_reset_chn_valid %0d c_access_over_release %0d",
        case_name, covered[0], covered[1], covered[2], covered[3], covered[4], covered[5]);
  endfunction

endmodule

bind bz_ce_top bz_ce_top_chk u_ce_top_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .s_pil_tvalid(s_pil_tvalid),
    .s_pil_tready(s_pil_tready),
    .s_pil_tdata (s_pil_tdata),
    .s_pil_tuser (s_pil_tuser),
    .s_pil_tlast (s_pil_tlast),
    .m_chn_tvalid(m_chn_tvalid),
    .m_chn_tready(m_chn_tready),
    .m_chn_tdata (m_chn_tdata),
    .m_chn_tuser (m_chn_tuser),
    .m_chn_tlast (m_chn_tlast)
);
