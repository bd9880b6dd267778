// Assertions on the noise unit: one status entry per slot, a fixed latency,
// and a level held until the DFT takes the token
module bz_ce_noise_chk (
    clk,
    rst_n,
    idft_noise_start,
    idft_noise_valid,
    idft_noise_last,
    idft_tok_valid,
    dft_tok_ready,
    noise_stat_push,
    noise_stat_data,
    noise_level,
    noise_level_valid,
    noise_busy
);

  `include "bz_ce_defs.vh"

  parameter integer LATENCY = 17;

  input logic clk;
  input logic rst_n;
  input logic idft_noise_start;
  input logic idft_noise_valid;
  input logic idft_noise_last;
  input logic idft_tok_valid;
  input logic dft_tok_ready;
  input logic noise_stat_push;
  input logic [CE_STAT_W-1:0] noise_stat_data;
  input logic [CE_LEVEL_W-1:0] noise_level;
  input logic noise_level_valid;
  input logic noise_busy;

  logic hand;
  logic in_slot;
  logic collecting;
  logic [1:0] pushes;

  assign hand = idft_tok_valid && dft_tok_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot <= 1'b0;
      collecting <= 1'b0;
      pushes <= '0;
    end else begin
      if (idft_noise_start) in_slot <= 1'b1;
      else if (hand) in_slot <= 1'b0;
      if (idft_noise_start) collecting <= 1'b1;
      else if (idft_noise_last) collecting <= 1'b0;
      if (idft_noise_start) pushes <= '0;
      else if (noise_stat_push && pushes != 2'd3) pushes <= pushes + 2'd1;
    end
  end

  initial begin
    if (LATENCY >= 64) $error("noise latency %0d is not under 64 cycles", LATENCY);
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_noise_start |-> !in_slot && !noise_level_valid && !noise_busy);

  a_valid_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) idft_noise_valid |-> collecting);

  a_last_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_noise_last |-> collecting || idft_noise_start);

  a_push_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_noise_last |-> ##LATENCY noise_stat_push);

  a_push_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      noise_stat_push |-> in_slot && !collecting && pushes == '0);

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) hand |-> pushes == 2'd1 && in_slot);

  a_level_with_push :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(noise_level_valid) |-> noise_stat_push);

  a_level_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      noise_level_valid && !hand |=> noise_level_valid && $stable(noise_level));

  a_level_clear :
  assert property (@(posedge clk) disable iff (!rst_n) hand |=> !noise_level_valid);

  a_level_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !noise_stat_push |-> $stable(noise_level));

  a_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      noise_stat_push && noise_stat_data[CE_STAT_W-1] |-> noise_stat_data[CE_NV_W-1:0] == '0 &&
          noise_level == '0);

  a_noise_var_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      noise_stat_push && !noise_stat_data[CE_STAT_W-1] |-> noise_stat_data[CE_NV_W-1:0] != '0);

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({noise_stat_push, noise_level_valid}) &&
          (!noise_stat_push || !$isunknown({noise_stat_data, noise_level})));

endmodule

// Latency: three tree stages, the finishing steps and the push register
bind bz_ce_noise bz_ce_noise_chk #(
    .LATENCY(STEP_PUSH + 5)
) u_bz_ce_noise_chk (
    .clk(clk),
    .rst_n(rst_n),
    .idft_noise_start(idft_noise_start),
    .idft_noise_valid(idft_noise_valid),
    .idft_noise_last(idft_noise_last),
    .idft_tok_valid(idft_tok_valid),
    .dft_tok_ready(dft_tok_ready),
    .noise_stat_push(noise_stat_push),
    .noise_stat_data(noise_stat_data),
    .noise_level(noise_level),
    .noise_level_valid(noise_level_valid),
    .noise_busy(|{noise_step_q, noise_last_s1, noise_last_s2, noise_last_s3})
);
