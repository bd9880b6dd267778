// Reset synchronizer
module bz_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg rst_meta_q;
  reg rst_q;

  // Both edges of rst_n go through the flops, with no asynchronous clear, so
  // the internal reset asserts and releases just after a clock edge. A block
  // reset alone must not change a handshake seen by a running neighbour
  // between its edges.
  always @(posedge clk) begin
    rst_meta_q <= rst_n;
    rst_q <= rst_meta_q;
  end

  assign rst_sync_n = rst_q;

endmodule
