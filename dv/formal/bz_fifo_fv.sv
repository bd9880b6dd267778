// Formal harness of the flop FIFO
module bz_fifo_fv #(
    parameter integer WIDTH  = 4,
    parameter integer DEPTH  = 3,
    parameter integer ADDR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_ready,
    input logic track_arm
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [ADDR_W:0] level;

  bz_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(in_valid),
      .fifo_in_ready(in_ready),
      .fifo_in_data(in_data),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(out_ready),
      .fifo_out_data(out_data),
      .fifo_level(level)
  );

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Previous cycle
  logic past_ok = 1'b0;
  logic past_push;
  logic past_pop;
  logic past_stall;
  logic [ADDR_W:0] past_level;
  logic [WIDTH-1:0] past_out_data;

  always_ff @(posedge clk) begin
    past_ok <= rst_n;
    past_push <= push;
    past_pop <= pop;
    past_stall <= out_valid && !out_ready;
    past_level <= level;
    past_out_data <= out_data;
  end

  // Tracked word: one push chosen by the solver, and how many words are ahead of it
  logic track_live = 1'b0;
  logic [WIDTH-1:0] track_data;
  logic [ADDR_W:0] track_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_live <= 1'b0;
    end else if (!track_live) begin
      if (track_arm && push) begin
        track_live  <= 1'b1;
        track_data  <= in_data;
        track_ahead <= level - pop;
      end
    end else if (pop) begin
      if (track_ahead == 0) begin
        track_live <= 1'b0;
      end else begin
        track_ahead <= track_ahead - 1'b1;
      end
    end
  end

  // Pointer distance modulo the depth
  wire [ADDR_W+1:0] ptr_dist = ({1'b0, dut.wr_ptr_q} + DEPTH - dut.rd_ptr_q) % DEPTH;

  always_comb begin
    if (rst_n) begin
      a_level_max: assert (level <= DEPTH);
      a_ready: assert (in_ready == (level != DEPTH));
      a_valid: assert (out_valid == (level != 0));
      a_wr_ptr: assert (dut.wr_ptr_q < DEPTH);
      a_rd_ptr: assert (dut.rd_ptr_q < DEPTH);
      a_ptr_level: assert (ptr_dist == level % DEPTH);

      // The tracked word leaves at its place in line, unchanged, and only once
      if (track_live) begin
        a_track_inside: assert (track_ahead < level);
        if (pop && track_ahead == 0) begin
          a_track_data: assert (out_data == track_data);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (past_ok && rst_n) begin
      a_level_step: assert (level == past_level + past_push - past_pop);
      a_out_hold: assert (!past_stall || (out_valid && out_data == past_out_data));
    end
  end

endmodule
