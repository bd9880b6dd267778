// Port timing around rst_n, for any of the blocks
`timescale 1ns / 1ps

module bz_tb_reset_mon #(
    parameter int Width = 1,
    parameter string Names = "",
    // bits that must be high at the edge after R
    parameter logic [Width-1:0] ReadyAfterRelease = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pready,
    input logic [Width-1:0] handshakes,
    input logic             pslverr
);

  bit armed = 0;
  int failures = 0;
  int changes = 0;
  int quiet_edges = 0;
  int releases = 0;
  string block_name = "";

  realtime last_edge = 0.0;
  int low_edges = 0;
  int high_edges = 0;
  bit in_reset = 0;
  bit seen_reset = 0;
  bit first_after_release = 0;

  task automatic fail(input string text);
    failures++;
    if (failures <= 20) $error("[rst] %s: %s", block_name, text);
  endtask

  // Record the edge time in the same time step as the outputs it launches,
  // so the order of the two within the step does not matter.
  always @(posedge clk) last_edge = $realtime;

  // The zero-delay outputs that follow an edge change in that edge's time
  // step. Any other change came from rst_n between edges.
  always @(pready or handshakes or pslverr) begin
    changes++;
    if (armed && $realtime != last_edge)
      fail($sformatf(
           "output changed at %0.3f ns, the last rising edge of clk was at %0.3f ns: pready %b pslverr %b, %s %b",
           $realtime, last_edge, pready, pslverr, Names, handshakes));
  end

  // Reset window. A is the second edge that samples rst_n low, R the third
  // that samples it high. The values checked at an edge are those launched
  // by the edge before, so the window starts one edge after A and includes R.
  always @(posedge clk) begin
    if (armed && in_reset) begin
      quiet_edges++;
      if (pready || |handshakes)
        fail($sformatf("active between A and R at %0.3f ns: pready %b, %s %b", $realtime, pready,
                       Names, handshakes));
    end
    if (armed && seen_reset && !in_reset && !pready)
      fail($sformatf("pready low at %0.3f ns, after R", $realtime));
    if (armed && first_after_release && (handshakes & ReadyAfterRelease) != ReadyAfterRelease)
      fail($sformatf("at the edge after R (%0.3f ns): %s %b, the ready bits %b must be high",
                     $realtime, Names, handshakes, ReadyAfterRelease));
    first_after_release = 0;

    if (!rst_n) begin
      low_edges++;
      high_edges = 0;
    end else begin
      high_edges++;
      low_edges = 0;
    end
    if (low_edges == 2) begin
      in_reset = 1;
      seen_reset = 1;
    end
    if (high_edges == 3 && in_reset) begin
      in_reset = 0;
      first_after_release = 1;
      releases++;
    end
  end

endmodule
