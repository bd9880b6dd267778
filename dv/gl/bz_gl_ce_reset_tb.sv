// Reset of the estimator's netlist from an unknown state
`timescale 1ns / 1ps

module bz_gl_ce_reset_tb;

  localparam int ResetCycles = 8;
  localparam int IdleCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always begin
    #1.042 clk = 1'b1;
    #1.041 clk = 1'b0;
  end

  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  logic         s_pil_tready;
  logic         m_chn_tvalid;
  logic [255:0] m_chn_tdata;
  logic [  3:0] m_chn_tuser;
  logic         m_chn_tlast;

  // Inputs idle and known, the channel sink ready
  bz_ce_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (1'b0),
      .penable     (1'b0),
      .pwrite      (1'b0),
      .paddr       (12'd0),
      .pwdata      (32'd0),
      .pstrb       (4'd0),
      .pprot       (3'd0),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .s_pil_tvalid(1'b0),
      .s_pil_tready(s_pil_tready),
      .s_pil_tdata (256'd0),
      .s_pil_tuser (8'd0),
      .s_pil_tlast (1'b0),
      .m_chn_tvalid(m_chn_tvalid),
      .m_chn_tready(1'b1),
      .m_chn_tdata (m_chn_tdata),
      .m_chn_tuser (m_chn_tuser),
      .m_chn_tlast (m_chn_tlast)
  );

  wire [4:0] controls = {s_pil_tready, m_chn_tvalid, pready, pslverr, irq};

  int unknown_cycles = 0;
  int first_bad = -1;

  // The reset falls after time zero, so the asynchronous clears see an edge
  initial begin
    #0.05;
    $display("[gl] before reset: controls %b", controls);
    if (!$isunknown(controls)) $error("[gl] the controls are known before reset, so the run does not start from X");
    #0.05 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.1 rst_n = 1'b1;
    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (first_bad < 0) begin
          first_bad = cycle;
          $display("[gl] cycle %0d after reset: pil_tready %b chn_tvalid %b pready %b pslverr %b irq %b",
                   cycle, s_pil_tready, m_chn_tvalid, pready, pslverr, irq);
        end
      end
    end
    if (unknown_cycles == 0) begin
      $display("[gl] reset from X: PASSED, controls known for %0d cycles after release", IdleCycles);
    end else begin
      $error("[gl] reset from X: FAILED, controls unknown in %0d of %0d cycles", unknown_cycles, IdleCycles);
    end
    $finish;
  end

endmodule
