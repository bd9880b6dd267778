// Transform lane unit testbench: a forward and an inverse lane side by side
module bz_ce_fft_tb;

  localparam int TIMEOUT = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  always #1 clk = ~clk;

  logic fwd_done;
  logic inv_done;
  int   fwd_errors;
  int   inv_errors;
  int   fwd_frames;
  int   inv_frames;

  bz_ce_fft_tb_lane #(
      .INVERSE(0),
      .NAME   ("fwd")
  ) u_fwd (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .done      (fwd_done),
      .errors    (fwd_errors),
      .frames_out(fwd_frames)
  );

  bz_ce_fft_tb_lane #(
      .INVERSE(1),
      .NAME   ("inv")
  ) u_inv (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .done      (inv_done),
      .errors    (inv_errors),
      .frames_out(inv_frames)
  );

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    start <= 1'b1;
    fork
      wait (fwd_done && inv_done);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $error("watchdog: forward %0d frames, inverse %0d frames out", fwd_frames, inv_frames);
      end
    join_any
    if (!(fwd_done && inv_done) || fwd_errors != 0 || inv_errors != 0 || fwd_frames != u_fwd.frame_count ||
        inv_frames != u_inv.frame_count) begin
      $error("FAIL: forward %0d/%0d frames %0d errors, inverse %0d/%0d frames %0d errors", fwd_frames,
             u_fwd.frame_count, fwd_errors, inv_frames, u_inv.frame_count, inv_errors);
    end else begin
      $display("PASS: forward %0d frames, inverse %0d frames, bit-exact", fwd_frames, inv_frames);
    end
    $finish;
  end

endmodule
