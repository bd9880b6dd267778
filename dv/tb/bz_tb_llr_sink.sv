// LLR stream sink with programmable backpressure
`timescale 1ns / 1ps

module bz_tb_llr_sink (
    input  logic clk,
    input  logic tvalid,
    output logic tready,
    input  logic tlast
);

  localparam int ModeReady = 0;
  localparam int ModeRandom = 1;
  localparam int ModeFreeze = 2;

  int mode = ModeReady;
  int ready_pct = 100;
  int freeze_len = 2000;
  int freeze_every = 700;
  int rng = 1;

  int freeze_left = 0;
  int freezes = 0;
  int stall_cycles = 0;

  initial tready = 1'b1;

  task automatic configure(input string name, input int pct, input int length, input int every,
                           input int seed);
    case (name)
      "ready":  mode = ModeReady;
      "random": mode = ModeRandom;
      "freeze": mode = ModeFreeze;
      default:  $fatal(1, "[sink] unknown mode %s", name);
    endcase
    ready_pct = pct;
    freeze_len = length;
    freeze_every = every;
    rng = seed;
    tready = (mode == ModeReady);
  endtask

  function automatic bit draw(input int percent);
    return $unsigned($random(rng)) % 100 < percent;
  endfunction

  // A freeze starts inside a user-block, so the pass stops halfway.
  always @(posedge clk) begin
    if (tvalid && !tready) stall_cycles++;

    if (freeze_left > 0) freeze_left--;
    if (mode == ModeFreeze && tvalid && tready && !tlast && freeze_left == 0 && $unsigned(
            $random(rng)
        ) % freeze_every == 0) begin
      freeze_left = freeze_len;
      freezes++;
    end

    case (mode)
      ModeReady:  tready <= 1'b1;
      ModeRandom: tready <= draw(ready_pct);
      default:    tready <= freeze_left == 0 && draw(ready_pct);
    endcase
  end

endmodule
