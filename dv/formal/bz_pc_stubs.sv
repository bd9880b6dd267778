// Stand-ins for the precoder's datapath blocks in the control proofs. The RAM
// banks, the Gram engine, the normalization and the complex products leave
// their outputs undriven, which the prover reads as free inputs, so the proofs
// hold whatever the channel, the Gram words and the products are. An inverse
// engine keeps its one rule, a done pulse for every start, and finishes after
// any number of cycles.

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

module bz_pc_load_gram (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          gram_in_valid,
    input  wire [ 191:0] gram_in_vec,
    input  wire          gram_in_first,
    input  wire          gram_in_emit,
    output wire          gram_busy,
    output wire          gram_out_valid,
    output wire [ 247:0] gram_out_diag,
    output wire [1735:0] gram_out_off
);
endmodule

module bz_pc_load_norm (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          norm_in_valid,
    input  wire [ 247:0] norm_in_diag,
    input  wire [1735:0] norm_in_off,
    input  wire [   7:0] norm_in_mask,
    input  wire [  23:0] norm_in_alpha,
    output wire          norm_busy,
    output wire          norm_out_valid,
    output wire [1147:0] norm_out_word
);
endmodule

module bz_cmul #(
    parameter integer A_W = 12,
    parameter integer B_W = 18
) (
    input  wire                      clk,
    input  wire        [  2*A_W-1:0] cmul_a,
    input  wire        [  2*B_W-1:0] cmul_b,
    output wire signed [A_W+B_W-1:0] cmul_rr,
    output wire signed [A_W+B_W-1:0] cmul_ii,
    output wire signed [A_W+B_W-1:0] cmul_ri,
    output wire signed [A_W+B_W-1:0] cmul_ir
);
endmodule

module bz_pc_inv_eng (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          eng_start,
    input  wire [ 135:0] eng_bd,
    input  wire [1007:0] eng_bo,
    input  wire [  23:0] eng_q,
    input  wire [   7:0] eng_mask,
    input  wire [   6:0] eng_floor,
    input  wire [   3:0] eng_s,
    output wire          eng_done,
    output wire [1158:0] eng_aword,
    output wire [   3:0] eng_clamp
);
  // The finishing cycle is the prover's choice
  wire finish;
  reg  running_q;

  assign eng_done = running_q && finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (eng_start) begin
      running_q <= 1'b1;
    end else if (eng_done) begin
      running_q <= 1'b0;
    end
  end
endmodule
