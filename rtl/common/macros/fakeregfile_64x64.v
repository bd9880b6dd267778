// Simulation model of the ASAP7 fakeregfile_64x64 1R1W register file macro
module fakeregfile_64x64 (
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in,
    rclk,
    ren_in,
    raddr_in,
    rdata_out
);
  localparam integer WORD_W = 64;
  localparam integer DEPTH = 64;
  localparam integer ADDR_W = 6;

  input wire wclk;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [WORD_W-1:0] wdata_in;
  input wire [WORD_W-1:0] wmask_in;
  input wire rclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output reg [WORD_W-1:0] rdata_out;

  reg [WORD_W-1:0] mem_q[0:DEPTH-1];

  // Bit write under the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // With both ports on one clock a read of the address being written returns
  // the old word. The output is X after a cycle without a read, as for the
  // one-port macros.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= {WORD_W{1'bx}};
    end
  end

endmodule
