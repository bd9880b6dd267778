// Antenna stream sink: always ready, random, or held for long stretches
`timescale 1ns / 1ps

module bz_pc_tb_ant_sink (
    input  logic clk,
    input  logic tvalid,
    output logic tready
);

  localparam int ModeReady = 0;
  localparam int ModeRandom = 1;
  localparam int ModeStretch = 2;

  int mode = ModeRandom;
  int ready_pct = 70;
  bit hold = 0;
  int rng = 1;
  int stretch_left = 0;
  bit stretch_ready = 1;

  int stall_cycles = 0;
  int held_cycles = 0;

  initial tready = 1'b0;

  task automatic configure(input string name, input int pct, input int seed);
    case (name)
      "ready":   mode = ModeReady;
      "random":  mode = ModeRandom;
      "stretch": mode = ModeStretch;
      default:   $fatal(1, "[sink] unknown mode %s", name);
    endcase
    ready_pct = pct;
    rng = seed;
  endtask

  // A hold drops TREADY at the next edge and keeps it low until released.
  task automatic set_hold(input bit value);
    hold = value;
  endtask

  // Stretches of 1 to 2,000 cycles, ready or held
  function automatic bit draw();
    if (mode == ModeRandom) return $unsigned($random(rng)) % 100 < ready_pct;
    if (stretch_left == 0) begin
      stretch_ready = $unsigned($random(rng)) % 100 < ready_pct;
      stretch_left  = 1 + $unsigned($random(rng)) % 2000;
    end
    stretch_left--;
    return stretch_ready;
  endfunction

  // TREADY keeps moving through a reset, so the block sees a ready sink and a
  // stalled one in its first cycles out of reset.
  always @(posedge clk) begin
    if (tvalid && !tready) stall_cycles++;
    if (hold) held_cycles++;

    if (hold) tready <= 1'b0;
    else if (mode == ModeReady) tready <= 1'b1;
    else tready <= draw();
  end

endmodule
