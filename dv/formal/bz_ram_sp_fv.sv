// One-port RAM that remembers a single address, chosen by the prover, and reads
// anything elsewhere. The FIFO proofs use it in place of the real RAM wrapper.
module bz_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

  // Watched address, loaded once in the first cycle. A register that only
  // holds itself is removed by the optimizer, so it takes a free input instead.
  reg watch_loaded = 1'b0;
  reg [ADDR_W-1:0] watch_addr;
  reg [WIDTH-1:0] watch_word;
  reg watch_written = 1'b0;
  wire [ADDR_W-1:0] watch_pick;
  wire [WIDTH-1:0] other_word;

  always @(posedge clk) begin
    watch_loaded <= 1'b1;
    if (!watch_loaded) begin
      watch_addr <= watch_pick;
    end
  end

  always @(*) begin
    assume (watch_pick < DEPTH);
  end

  always @(posedge clk) begin
    if (ram_en && ram_we && ram_addr == watch_addr) begin
      watch_word <= ram_wdata;
      watch_written <= 1'b1;
    end
  end

  // Registered read that holds between reads
  always @(posedge clk) begin
    if (ram_en && !ram_we) begin
      ram_rdata <= (ram_addr == watch_addr && watch_written) ? watch_word : other_word;
    end
  end

endmodule
