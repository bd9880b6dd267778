// Port rules of bz_distributed_top around reset and on the LLR stream

module bz_dist_port_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        irq,
    input logic [ 3:0] s_ru_tvalid,
    input logic [ 3:0] s_ru_tready,
    input logic        m_llr_tvalid,
    input logic        m_llr_tready,
    input logic [63:0] m_llr_tdata,
    input logic [ 2:0] m_llr_tid,
    input logic [ 8:0] m_llr_tuser,
    input logic        m_llr_tlast
);

  string case_name = "";
  int    failures = 0;
  int    failed[string];

  function automatic void fail(input string check, input string text);
    failures++;
    failed[check]++;
    if (failures <= 20) $error("[tb] case %s: %s check: %s", case_name, check, text);
  endfunction

  // internal reset and edge R, rebuilt from rst_n as in bz_top_chk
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

  // From a random start a flop whose reset input is already low takes its
  // reset value only at the first edge, so the checks start at the third.
  int edges = 0;

  always @(posedge clk) begin
    if (edges >= 2 && !released) begin
      if (pready || s_ru_tready != 4'b0 || m_llr_tvalid || irq)
        fail("reset_ports", $sformatf(
             "between edges A and R: pready %b s_ru_tready %b m_llr_tvalid %b irq %b", pready,
             s_ru_tready, m_llr_tvalid, irq));
      if ((s_ru_tvalid & s_ru_tready) != 4'b0 || (m_llr_tvalid && m_llr_tready) ||
          (psel && penable && pready))
        fail("reset_ports", "transfer between edges A and R");
    end
    if (edges >= 2 && released) begin
      if (!pready) fail("reset_ports", "pready low after edge R");
      if ($isunknown({s_ru_tready, m_llr_tvalid, irq}))
        fail("outputs_known", $sformatf("s_ru_tready %b m_llr_tvalid %b irq %b unknown after edge R",
                                        s_ru_tready, m_llr_tvalid, irq));
      if (m_llr_tvalid === 1'b1 && $isunknown({m_llr_tdata, m_llr_tid, m_llr_tuser, m_llr_tlast}))
        fail("outputs_known", "unknown LLR beat");
    end
    edges++;
  end

endmodule

bind bz_distributed_top bz_dist_port_chk u_port_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .irq         (irq),
    .s_ru_tvalid (s_ru_tvalid),
    .s_ru_tready (s_ru_tready),
    .m_llr_tvalid(m_llr_tvalid),
    .m_llr_tready(m_llr_tready),
    .m_llr_tdata (m_llr_tdata),
    .m_llr_tid   (m_llr_tid),
    .m_llr_tuser (m_llr_tuser),
    .m_llr_tlast (m_llr_tlast)
);
