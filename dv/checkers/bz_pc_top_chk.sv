// Port checker of bz_pc_top

module bz_pc_top_chk (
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
    input logic         s_chn_tvalid,
    input logic         s_chn_tready,
    input logic [255:0] s_chn_tdata,
    input logic [  3:0] s_chn_tuser,
    input logic         s_chn_tlast,
    input logic         s_sym_tvalid,
    input logic         s_sym_tready,
    input logic [255:0] s_sym_tdata,
    input logic [  7:0] s_sym_tuser,
    input logic         s_sym_tlast,
    input logic         m_ant_tvalid,
    input logic         m_ant_tready,
    input logic [255:0] m_ant_tdata,
    input logic [  8:0] m_ant_tuser,
    input logic         m_ant_tlast
);

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegDescSize = 12'h010;
  localparam logic [11:0] RegDescAlpha = 12'h014;
  localparam logic [11:0] RegDescPush = 12'h020;
  localparam logic [11:0] RegQueue = 12'h024;
  localparam logic [11:0] RegStatus = 12'h030;
  localparam logic [11:0] RegStatusBeta = 12'h034;
  localparam logic [11:0] RegStatusPop = 12'h038;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegErrDesc = 12'h050;
  localparam logic [11:0] RegBlocksDone = 12'h06C;
  localparam logic [11:0] RegLimitCommit = 12'h070;
  localparam logic [11:0] RegLimitState = 12'h074;
  localparam logic [11:0] RegLimit = 12'h100;
  localparam logic [11:0] RegLimitCur = 12'h200;
  localparam logic [31:0] IdValue = 32'h5043_0100;

  localparam int NumTags = 16;
  localparam int MaxPending = 64;

  int failures = 0;

  function automatic void report(input string text);
    failures++;
    $error("[pc chk] %s", text);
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
  assert property (@(posedge clk) !released |->
      !pready && !s_chn_tready && !s_sym_tready && !m_ant_tvalid && !irq)
  else
    report($sformatf(
           "between edges A and R: pready %b s_chn_tready %b s_sym_tready %b m_ant_tvalid %b irq %b",
           pready,
           s_chn_tready,
           s_sym_tready,
           m_ant_tvalid,
           irq
           ));

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !released |->
      !(s_chn_tvalid && s_chn_tready) && !(s_sym_tvalid && s_sym_tready) &&
      !(m_ant_tvalid && m_ant_tready) && !(psel && penable && pready))
  else report("transfer between edges A and R");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!released) !$isunknown(
      {pready, irq, s_chn_tready, s_sym_tready, m_ant_tvalid}
  ))
  else report("pready, irq, a TREADY or m_ant_tvalid unknown");

  // APB slave
  logic apb_done;
  logic listed;
  logic writable;

  assign apb_done = psel && penable && pready;

  always_comb begin
    listed   = 1'b0;
    writable = 1'b1;
    case (paddr)
      RegId, RegQueue, RegStatus, RegStatusBeta, RegLimitState: begin
        listed   = 1'b1;
        writable = 1'b0;
      end
      RegDescSize, RegDescAlpha, RegDescPush, RegStatusPop, RegIrqStatus, RegIrqEnable,
          RegLimitCommit:
      listed = 1'b1;
      default: begin
        listed = paddr[1:0] == 2'b00 &&
            ((paddr >= RegErrDesc && paddr <= RegBlocksDone) ||
             (paddr >= RegLimit && paddr < RegLimit + 12'h100) ||
             (paddr >= RegLimitCur && paddr < RegLimitCur + 12'h100));
        writable = !(paddr >= RegLimitCur && paddr < RegLimitCur + 12'h100);
      end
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
  else report($sformatf("unknown APB response at 0x%03h", $sampled(paddr)));

  a_unlisted_error :
  assert property (@(posedge clk) apb_done && !listed |-> pslverr)
  else report($sformatf("access of the unlisted address 0x%03h without PSLVERR", $sampled(paddr)));

  a_error_read_zero :
  assert property (@(posedge clk) apb_done && !pwrite && pslverr |-> prdata == 32'h0)
  else report($sformatf("PSLVERR read of 0x%03h returns %08h", $sampled(paddr), $sampled(prdata)));

  a_listed_read_ok :
  assert property (@(posedge clk) apb_done && !pwrite && listed |-> !pslverr)
  else report($sformatf("read of 0x%03h returned PSLVERR", $sampled(paddr)));

  // Among the listed writes only a push and a zero limit can be refused, and
  // a zero limit always is.
  a_listed_write_ok :
  assert property (@(posedge clk) apb_done && pwrite && listed && paddr != RegDescPush &&
      !(paddr >= RegLimit && paddr < RegLimit + 12'h100 && pwdata[15:0] == 16'h0) |-> !pslverr)
  else report($sformatf("write of 0x%03h = %08h returned PSLVERR", $sampled(paddr), $sampled(pwdata)));

  a_zero_limit_refused :
  assert property (@(posedge clk) apb_done && pwrite && paddr >= RegLimit &&
      paddr < RegLimit + 12'h100 && pwdata[15:0] == 16'h0 |-> pslverr)
  else report($sformatf("zero limit written to 0x%03h without PSLVERR", $sampled(paddr)));

  a_read_only_write_ok :
  assert property (@(posedge clk) apb_done && pwrite && listed && !writable |-> !pslverr)
  else report($sformatf("write of the read-only 0x%03h returned PSLVERR", $sampled(paddr)));

  a_id_value :
  assert property (@(posedge clk) apb_done && !pwrite && paddr == RegId |-> prdata == IdValue)
  else report($sformatf("ID reads %08h", $sampled(prdata)));

  a_spare_bits_zero :
  assert property (@(posedge clk) apb_done && !pwrite && !pslverr |->
      (paddr != RegQueue || (prdata & 32'hfffe_ff08) == 0) &&
      (paddr != RegStatus || (prdata & 32'h7ff8_e0c0) == 0) &&
      (paddr != RegStatusBeta || prdata[31:24] == 0) &&
      (paddr != RegLimitState || prdata[31:1] == 0) &&
      (!(paddr >= RegErrDesc && paddr <= RegBlocksDone) || prdata[31:16] == 0) &&
      (!(paddr >= RegLimit && paddr < RegLimitCur + 12'h100) || prdata[31:16] == 0))
  else report($sformatf("read of 0x%03h returns %08h with an undefined bit set", $sampled(paddr), $sampled(prdata)));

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

  a_apb_enable_selected :
  assert property (@(posedge clk) disable iff (!rst_q) penable |-> psel)
  else report("penable without psel");

  // Streams: a beat, once offered, stays until it moves
  a_chn_stable :
  assert property (@(posedge clk) disable iff (!rst_q) s_chn_tvalid && !s_chn_tready |=>
      s_chn_tvalid && $stable(
      s_chn_tdata
  ) && $stable(
      s_chn_tuser
  ) && $stable(
      s_chn_tlast
  ))
  else report("channel beat changed or withdrawn while stalled");

  a_sym_stable :
  assert property (@(posedge clk) disable iff (!rst_q) s_sym_tvalid && !s_sym_tready |=>
      s_sym_tvalid && $stable(
      s_sym_tdata
  ) && $stable(
      s_sym_tuser
  ) && $stable(
      s_sym_tlast
  ))
  else report("symbol beat changed or withdrawn while stalled");

  a_ant_stable :
  assert property (@(posedge clk) disable iff (!rst_q) m_ant_tvalid && !m_ant_tready |=>
      m_ant_tvalid && $stable(
      m_ant_tdata
  ) && $stable(
      m_ant_tuser
  ) && $stable(
      m_ant_tlast
  ))
  else report("antenna beat changed or withdrawn while stalled");

  a_ant_known :
  assert property (@(posedge clk) disable iff (!released) m_ant_tvalid |-> !$isunknown(
      {m_ant_tdata, m_ant_tuser, m_ant_tlast}
  ))
  else report("unknown antenna beat");

  a_inputs_valid_known :
  assert property (@(posedge clk) disable iff (!released) !$isunknown(
      {s_chn_tvalid, s_sym_tvalid, m_ant_tready}
  ))
  else report("s_chn_tvalid, s_sym_tvalid or m_ant_tready unknown");

  // Descriptors seen on the bus: the N of each tag
  logic [31:0] size_q;
  logic [ 3:0] next_tag_q;
  logic [ 8:0] tag_size_q[NumTags];
  logic        tag_known_q[NumTags];

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      size_q     <= '0;
      next_tag_q <= '0;
      for (int t = 0; t < NumTags; t++) begin
        tag_size_q[t] <= '0;
        tag_known_q[t] <= 1'b0;
      end
    end else if (released && apb_done && pwrite) begin
      if (paddr == RegDescSize) size_q <= pwdata;
      if (paddr == RegDescPush && !pslverr) begin
        next_tag_q <= next_tag_q + 4'd1;
        tag_known_q[next_tag_q] <= 1'b1;
        tag_size_q[next_tag_q] <= 9'd64 << size_q[1:0];
      end
    end
  end

  // Antenna packets: 8N beats of one tag. An erased first beat makes the
  // whole packet erased zeros, because only an erased slot sets the flag
  // before the last beat.
  logic        ant_beat;
  logic        ant_open_q;
  logic [ 8:0] ant_user_q;
  int          ant_count_q;

  assign ant_beat = m_ant_tvalid && m_ant_tready;

  always_ff @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      ant_open_q  <= 1'b0;
      ant_user_q  <= '0;
      ant_count_q <= 0;
    end else if (ant_beat) begin
      ant_open_q  <= !m_ant_tlast;
      ant_count_q <= m_ant_tlast ? 0 : ant_count_q + 1;
      if (!ant_open_q) ant_user_q <= m_ant_tuser;
    end
  end

  a_ant_user_held :
  assert property (@(posedge clk) disable iff (!rst_q) ant_beat && ant_open_q && !m_ant_tlast |->
      m_ant_tuser == ant_user_q)
  else
    report($sformatf(
           "antenna TUSER changed from %03h to %03h inside a packet", ant_user_q, m_ant_tuser));

  a_ant_last_user :
  assert property (@(posedge clk) disable iff (!rst_q) ant_beat && ant_open_q && m_ant_tlast |->
      m_ant_tuser[7:0] == ant_user_q[7:0] && (m_ant_tuser[8] || !ant_user_q[8]))
  else
    report($sformatf(
           "antenna TUSER %03h on the last beat of a packet that began with %03h",
           m_ant_tuser,
           ant_user_q
           ));

  a_ant_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_q) ant_beat &&
      (ant_open_q ? ant_user_q[8] : (m_ant_tuser[8] && !m_ant_tlast)) |-> m_ant_tdata == '0)
  else report($sformatf("erased antenna beat %03h with data", m_ant_tuser));

  a_ant_packet_length :
  assert property (@(posedge clk) disable iff (!released) ant_beat |->
      tag_known_q[m_ant_tuser[7:4]] &&
      m_ant_tlast == (ant_count_q + 1 == 8 * int'(tag_size_q[m_ant_tuser[7:4]])))
  else
    report($sformatf(
           "antenna packet %03h: TLAST %0d on beat %0d, packets of the tag are %0d beats%s",
           $sampled(m_ant_tuser),
           $sampled(m_ant_tlast),
           $sampled(ant_count_q),
           8 * int'(tag_size_q[$sampled(m_ant_tuser[7:4])]),
           tag_known_q[$sampled(m_ant_tuser[7:4])] ? "" : " (tag never pushed)"
           ));

  // One packet per accepted block, in order: every antenna packet matches a
  // symbol packet already begun, and those skipped over were discarded.
  logic [7:0] sym_pending[$];
  logic       sym_open_q;

  always @(posedge clk or negedge rst_q) begin
    if (!rst_q) begin
      sym_pending.delete();
      sym_open_q <= 1'b0;
    end else begin
      if (s_sym_tvalid && s_sym_tready) begin
        if (!sym_open_q) begin
          if (sym_pending.size() >= MaxPending) void'(sym_pending.pop_front());
          sym_pending.push_back(s_sym_tuser);
        end
        sym_open_q <= !s_sym_tlast;
      end
      if (ant_beat && !ant_open_q) begin
        while (sym_pending.size() > 0 && sym_pending[0] != m_ant_tuser[7:0])
          void'(sym_pending.pop_front());
        if (sym_pending.size() == 0)
          report($sformatf(
                 "antenna packet %03h without a symbol packet of that tag and block before it",
                 m_ant_tuser
                 ));
        else void'(sym_pending.pop_front());
      end
    end
  end

  // coverage
  c_ant_stall :
  cover property (@(posedge clk) disable iff (!rst_q) m_ant_tvalid && !m_ant_tready);
  c_sym_stall :
  cover property (@(posedge clk) disable iff (!rst_q) s_sym_tvalid && !s_sym_tready);
  c_chn_stall :
  cover property (@(posedge clk) disable iff (!rst_q) s_chn_tvalid && !s_chn_tready);
  c_erased_packet :
  cover property (@(posedge clk) disable iff (!rst_q) ant_beat && m_ant_tlast && m_ant_tuser[8]);
  c_push_refused :
  cover property (@(posedge clk) apb_done && pwrite && paddr == RegDescPush && pslverr);
  c_reset_ant_valid :
  cover property (@(posedge clk) released && m_ant_tvalid ##1 !rst_n);

  int   covered [6];
  logic ant_valid_seen;

  always @(posedge clk) begin
    if (rst_q && m_ant_tvalid && !m_ant_tready) covered[0]++;
    if (rst_q && s_sym_tvalid && !s_sym_tready) covered[1]++;
    if (rst_q && s_chn_tvalid && !s_chn_tready) covered[2]++;
    if (rst_q && ant_beat && m_ant_tlast && m_ant_tuser[8]) covered[3]++;
    if (apb_done && pwrite && paddr == RegDescPush && pslverr) covered[4]++;
    if (ant_valid_seen === 1'b1 && !rst_n) covered[5]++;
    ant_valid_seen <= released && m_ant_tvalid;
  end

  function automatic void report_coverage(input string case_name);
    $display(
        "[cover] case %s: c_ant_stall %0d c_sym_stall %0d c_chn_stall %0d c_erased_packet %0d c_push_refused %0d c_reset_ant_valid %0d",
        case_name, covered[0], covered[1], covered[2], covered[3], covered[4], covered[5]);
  endfunction

endmodule
