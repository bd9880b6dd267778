// Saturating event counter, cleared by a register write
module bz_ctrl_counter #(
    parameter integer CNT_W    = 16,
    parameter integer AMOUNT_W = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                cnt_clear,
    input  wire [AMOUNT_W-1:0] cnt_amount,
    output wire [   CNT_W-1:0] cnt_value,
    output wire                cnt_reached
);

  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  reg  [CNT_W-1:0] cnt_q;
  wire [  CNT_W:0] cnt_sum;
  wire [CNT_W-1:0] cnt_inc;
  wire [CNT_W-1:0] cnt_next;
  wire             cnt_event;

  // Clear first, then count. The clear selects the bare amount at the end, so
  // that the APB decode does not run through the adder.
  assign cnt_sum   = {1'b0, cnt_q} + {{(CNT_W + 1 - AMOUNT_W) {1'b0}}, cnt_amount};
  assign cnt_inc   = cnt_sum[CNT_W] ? CNT_MAX : cnt_sum[CNT_W-1:0];
  assign cnt_next  = cnt_clear ? {{(CNT_W - AMOUNT_W) {1'b0}}, cnt_amount} : cnt_inc;
  assign cnt_event = |cnt_amount;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= {CNT_W{1'b0}};
    end else if (cnt_clear || cnt_event) begin
      cnt_q <= cnt_next;
    end
  end

  assign cnt_value   = cnt_q;
  assign cnt_reached = cnt_event && !cnt_clear && (cnt_inc == CNT_MAX) && (cnt_q != CNT_MAX);

endmodule
