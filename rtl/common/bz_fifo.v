// Flop FIFO with valid/ready on both sides
module bz_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_in_valid,
    output wire             fifo_in_ready,
    input  wire [WIDTH-1:0] fifo_in_data,
    output wire             fifo_out_valid,
    input  wire             fifo_out_ready,
    output wire [WIDTH-1:0] fifo_out_data,
    output wire [  ADDR_W:0] fifo_level
);

  // Storage rounded up to a power of two so every pointer value reads a real word
  reg [WIDTH-1:0] mem_q[0:(1<<ADDR_W)-1];
  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] count_q;

  wire push = fifo_in_valid && fifo_in_ready;
  wire pop = fifo_out_valid && fifo_out_ready;

  assign fifo_in_ready = (count_q != DEPTH[ADDR_W:0]);
  assign fifo_out_valid = (count_q != {(ADDR_W + 1) {1'b0}});
  assign fifo_out_data = mem_q[rd_ptr_q];
  assign fifo_level = count_q;

  always @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= fifo_in_data;
    end
  end

  // Pointers wrap at DEPTH, which need not be a power of two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

endmodule
