// Fixed delay line of datapath flops, no reset
module bz_sol_delay #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1
) (
    // verilator lint_off UNUSEDSIGNAL  // a zero-depth line is a wire
    input  wire             clk,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [WIDTH-1:0] dly_in,
    output wire [WIDTH-1:0] dly_out
);

  generate
    if (DEPTH == 0) begin : g_wire
      assign dly_out = dly_in;
    end else begin : g_shift
      reg [WIDTH-1:0] dly_q[0:DEPTH-1];
      genvar k;

      always @(posedge clk) begin
        dly_q[0] <= dly_in;
      end

      for (k = 1; k < DEPTH; k = k + 1) begin : g_stage
        always @(posedge clk) begin
          dly_q[k] <= dly_q[k-1];
        end
      end

      assign dly_out = dly_q[DEPTH-1];
    end
  endgenerate

endmodule
