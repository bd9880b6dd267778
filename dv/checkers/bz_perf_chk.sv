// Performance monitors of the pass pipeline: solver occupancy and LLR FIFO stalls

module bz_perf_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_sol_valid
);

  longint unsigned issued;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  longint unsigned cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && seq_sol_valid) begin
      if (issued == 0) first_cycle <= cycle;
      last_cycle <= cycle;
      issued <= issued + 1;
    end
  end

  initial begin
    cycle = 0;
    issued = 0;
  end

  // Busy time counts four cycles per subcarrier, over the span from the first
  // issue to the last one
  final begin
    if (issued > 0)
      $display("[perf] solver busy %0.1f%% (%0d subcarriers in %0d cycles)",
               100.0 * 4 * issued / (last_cycle - first_cycle + 4), issued,
               last_cycle - first_cycle + 4);
  end

endmodule

module bz_perf_demap_chk (
    input logic clk,
    input logic rst_n,
    input logic dm_pipe_en,
    input logic dm_wait,
    input logic xf_i_valid
);

  bit no_llr_stall;
  longint unsigned fifo_stall;
  longint unsigned scalar_wait;

  initial begin
    no_llr_stall = $test$plusargs("no_llr_stall");
    fifo_stall = 0;
    scalar_wait = 0;
  end

  always_ff @(posedge clk) begin
    if (rst_n && xf_i_valid && !dm_pipe_en) fifo_stall <= fifo_stall + 1;
    if (rst_n && dm_wait) scalar_wait <= scalar_wait + 1;
  end

  // With an always-ready sink the transforms must never wait for LLR FIFO room
  a_no_llr_stall :
  assert property (@(posedge clk) disable iff (!rst_n || !no_llr_stall) xf_i_valid |-> dm_pipe_en);

  final begin
    $display("[perf] transform stalls on the LLR FIFO %0d cycles, waits for scalars %0d cycles",
             fifo_stall, scalar_wait);
  end

endmodule

bind bz_seq bz_perf_seq_chk u_perf_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_sol_valid(seq_sol_valid)
);

bind bz_demap bz_perf_demap_chk u_perf_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dm_pipe_en(dm_pipe_en),
    .dm_wait(dm_wait_q),
    .xf_i_valid(xf_i_valid)
);
