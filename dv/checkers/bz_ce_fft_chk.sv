// Assertions on the transform lane's frame streams and its fixed latency
module bz_ce_fft_chk (
    clk,
    rst_n,
    fft_ncode,
    fft_in_valid,
    fft_in_first,
    fft_out_valid,
    fft_out_first,
    fft_out_data,
    fft_out_index
);

  `include "bz_ce_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] fft_ncode;
  input logic fft_in_valid;
  input logic fft_in_first;
  input logic fft_out_valid;
  input logic fft_out_first;
  input logic [CE_XF_CPLX_W-1:0] fft_out_data;
  input logic [CE_IDX_W-1:0] fft_out_index;

  localparam int CNT_W = 12;

  // Frame length of the N code in force
  logic [1:0] frame_ncode_q;
  logic [CE_LOG2NMAX:0] size;
  assign size = 9'd64 << frame_ncode_q;

  // Positions in the input and output frames, and samples in flight
  logic [CE_LOG2NMAX:0] in_pos_q;
  logic [CE_LOG2NMAX:0] out_pos_q;
  logic [CNT_W-1:0] inflight_q;
  logic [CE_LOG2NMAX:0] in_size;
  assign in_size = 9'd64 << fft_ncode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ncode_q <= CE_N64;
      in_pos_q <= '0;
      out_pos_q <= '0;
      inflight_q <= '0;
    end else begin
      if (fft_in_valid && fft_in_first) begin
        frame_ncode_q <= fft_ncode;
        in_pos_q <= (in_size == 9'd1) ? '0 : 9'd1;
      end else if (in_pos_q != '0) begin
        in_pos_q <= (in_pos_q + 1'b1 == size) ? '0 : in_pos_q + 1'b1;
      end
      if (fft_out_valid) begin
        out_pos_q <= (out_pos_q + 1'b1 == size) ? '0 : out_pos_q + 1'b1;
      end
      inflight_q <= inflight_q + CNT_W'(fft_in_valid) - CNT_W'(fft_out_valid);
    end
  end

  wire busy = (inflight_q != '0) || (in_pos_q != '0);

  // Input frames: exactly N consecutive valid cycles from the first
  a_in_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fft_in_first |-> fft_in_valid);

  a_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) in_pos_q != '0 |-> fft_in_valid && !fft_in_first);

  a_in_framed :
  assert property (@(posedge clk) disable iff (!rst_n) fft_in_valid && !fft_in_first |-> in_pos_q != '0);

  // N code constant while any frame is in the lane
  a_ncode_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> fft_ncode == frame_ncode_q);

  // Output frames: N consecutive cycles, first with index 0, index counting up
  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_out_first |-> fft_out_valid && out_pos_q == '0 && fft_out_index == '0);

  a_out_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pos_q != '0 |-> fft_out_valid && !fft_out_first && fft_out_index == out_pos_q[CE_IDX_W-1:0]);

  a_out_framed :
  assert property (@(posedge clk) disable iff (!rst_n) fft_out_valid && !fft_out_first |-> out_pos_q != '0);

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) fft_out_valid |-> !$isunknown(fft_out_data));

  a_out_owed :
  assert property (@(posedge clk) disable iff (!rst_n) fft_out_valid |-> inflight_q != '0);

  // Fixed latency per N
  a_lat_64 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_in_valid && fft_in_first && fft_ncode == CE_N64 |-> ##CE_FFT_LAT_64 fft_out_first);

  a_lat_128 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_in_valid && fft_in_first && fft_ncode == CE_N128 |-> ##CE_FFT_LAT_128 fft_out_first);

  a_lat_256 :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_in_valid && fft_in_first && fft_ncode == CE_N256 |-> ##CE_FFT_LAT_256 fft_out_first);

endmodule

bind bz_ce_fft bz_ce_fft_chk u_bz_ce_fft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fft_ncode(fft_ncode),
    .fft_in_valid(fft_in_valid),
    .fft_in_first(fft_in_first),
    .fft_out_valid(fft_out_valid),
    .fft_out_first(fft_out_first),
    .fft_out_data(fft_out_data),
    .fft_out_index(fft_out_index)
);
