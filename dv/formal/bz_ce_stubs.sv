// Stand-ins for the estimator's datapath blocks in the ownership proofs. The
// RAMs, the pilot lanes and the sequence table leave their outputs undriven,
// which the prover reads as free inputs. The transform lane keeps its framing
// (valid, first and output position) at a fixed latency and leaves its data
// free, so the proofs hold whatever the samples are.

module bz_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);
endmodule

module bz_ce_in_lane (
    input  wire        clk,
    input  wire        lane_load,
    input  wire [31:0] lane_sample,
    input  wire [35:0] lane_table,
    output wire [35:0] lane_word
);
endmodule

module bz_ce_zc_rom (
    input  wire        clk,
    input  wire        rom_rd_en,
    input  wire [ 8:0] rom_addr,
    output wire [35:0] rom_data
);
endmodule

// The real lane's outputs follow its inputs by N + 31 cycles. The stand-in
// takes FV_FFT_LAT cycles, because no rule proved here depends on the figure.
module bz_ce_fft (
    clk,
    rst_n,
    fft_ncode,
    fft_in_valid,
    fft_in_first,
    fft_in_data,
    fft_out_valid,
    fft_out_first,
    fft_out_data,
    fft_out_index
);
  parameter integer INVERSE = 0;

  localparam integer FV_FFT_LAT = 3;

  input wire clk;
  input wire rst_n;
  input wire [1:0] fft_ncode;
  input wire fft_in_valid;
  input wire fft_in_first;
  input wire [43:0] fft_in_data;
  output wire fft_out_valid;
  output wire fft_out_first;
  output wire [43:0] fft_out_data;
  output wire [7:0] fft_out_index;

  reg [FV_FFT_LAT-1:0] fft_valid_q;
  reg [FV_FFT_LAT-1:0] fft_first_q;
  reg [7:0] fft_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_valid_q <= {FV_FFT_LAT{1'b0}};
      fft_first_q <= {FV_FFT_LAT{1'b0}};
    end else begin
      fft_valid_q <= {fft_valid_q[FV_FFT_LAT-2:0], fft_in_valid};
      fft_first_q <= {fft_first_q[FV_FFT_LAT-2:0], fft_in_valid && fft_in_first};
    end
  end

  always @(posedge clk) begin
    if (fft_out_valid) begin
      fft_index_q <= fft_out_index + 1'b1;
    end
  end

  assign fft_out_valid = fft_valid_q[FV_FFT_LAT-1];
  assign fft_out_first = fft_first_q[FV_FFT_LAT-1];
  assign fft_out_index = fft_out_first ? 8'd0 : fft_index_q;
endmodule
