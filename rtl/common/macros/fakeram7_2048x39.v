// Simulation model of the ASAP7 fakeram7_2048x39 one-port macro
module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  localparam integer WORD_W = 39;
  localparam integer DEPTH = 2048;
  localparam integer ADDR_W = 11;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [WORD_W-1:0] wd_in;
  output reg [WORD_W-1:0] rd_out;

  reg [WORD_W-1:0] mem_q[0:DEPTH-1];

  // A write cycle also reads and returns the old word. The output is not
  // kept while the macro is disabled, so we drive X to catch a user that
  // relies on it.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= {WORD_W{1'bx}};
    end
  end

endmodule
