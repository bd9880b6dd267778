// Reset of the precoder's netlist from an unknown state
`timescale 1ns / 1ps

module bz_gl_pc_reset_tb;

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
  logic         s_chn_tready;
  logic         s_sym_tready;
  logic         m_ant_tvalid;
  logic [255:0] m_ant_tdata;
  logic [  8:0] m_ant_tuser;
  logic         m_ant_tlast;

  // Inputs idle and known, the antenna sink ready
  bz_pc_top u_dut (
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
      .s_chn_tvalid(1'b0),
      .s_chn_tready(s_chn_tready),
      .s_chn_tdata (256'd0),
      .s_chn_tuser (4'd0),
      .s_chn_tlast (1'b0),
      .s_sym_tvalid(1'b0),
      .s_sym_tready(s_sym_tready),
      .s_sym_tdata (256'd0),
      .s_sym_tuser (8'd0),
      .s_sym_tlast (1'b0),
      .m_ant_tvalid(m_ant_tvalid),
      .m_ant_tready(1'b1),
      .m_ant_tdata (m_ant_tdata),
      .m_ant_tuser (m_ant_tuser),
      .m_ant_tlast (m_ant_tlast)
  );

  wire [5:0] controls = {s_chn_tready, s_sym_tready, m_ant_tvalid, pready, pslverr, irq};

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
          $display("[gl] cycle %0d after reset: chn_tready %b sym_tready %b ant_tvalid %b pready %b pslverr %b irq %b",
                   cycle, s_chn_tready, s_sym_tready, m_ant_tvalid, pready, pslverr, irq);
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
