// Cross-multiplication of two (accumulator, limit) pairs: py = acc_y lim_x
// against px = acc_x lim_y, exactly, each 56 x 16 product from four 18-bit
// partial products. One pair a cycle, fixed latency. Feeding the same pair
// on both sides gives acc lim on cmp_px.
module bz_pc_pow_cmp (
    clk,
    rst_n,
    cmp_in_valid,
    cmp_in_side,
    cmp_x_acc,
    cmp_x_lim,
    cmp_y_acc,
    cmp_y_lim,
    cmp_out_valid,
    cmp_out_side,
    cmp_gt,
    cmp_eq,
    cmp_px
);
  parameter integer SIDE_W = 2;
  // The upper CTRL_W bits of the side word are control and take the reset
  parameter integer CTRL_W = 1;

  `include "bz_pc_defs.vh"

  localparam integer CHUNK_W = 17;
  localparam integer NCHUNK = 4;
  localparam integer PP_W = CHUNK_W + 1 + PC_LIMIT_W + 1;
  localparam integer HALF_W = 2 * CHUNK_W + PC_LIMIT_W + 1;
  localparam integer PROD_W = PC_ACC_W + PC_LIMIT_W;
  localparam integer PART_W = 24;
  localparam integer LAT = 6;

  input wire clk;
  input wire rst_n;
  input wire cmp_in_valid;
  input wire [SIDE_W-1:0] cmp_in_side;
  input wire [PC_ACC_W-1:0] cmp_x_acc;
  input wire [PC_LIMIT_W-1:0] cmp_x_lim;
  input wire [PC_ACC_W-1:0] cmp_y_acc;
  input wire [PC_LIMIT_W-1:0] cmp_y_lim;
  output wire cmp_out_valid;
  output wire [SIDE_W-1:0] cmp_out_side;
  output reg cmp_gt;
  output reg cmp_eq;
  output reg [PROD_W-1:0] cmp_px;

  reg [LAT-1:0] cmp_valid_q;
  reg [CTRL_W-1:0] cmp_ctrl_q[0:LAT-1];
  reg [SIDE_W-CTRL_W-1:0] cmp_data_q[0:LAT-1];

  wire [NCHUNK*CHUNK_W-1:0] cmp_x_ext = {{(NCHUNK * CHUNK_W - PC_ACC_W) {1'b0}}, cmp_x_acc};
  wire [NCHUNK*CHUNK_W-1:0] cmp_y_ext = {{(NCHUNK * CHUNK_W - PC_ACC_W) {1'b0}}, cmp_y_acc};

  wire signed [PP_W-1:0] pp_x[0:NCHUNK-1];
  wire signed [PP_W-1:0] pp_y[0:NCHUNK-1];

  reg [HALF_W-1:0] x_lo_s3;
  reg [HALF_W-1:0] y_lo_s3;
  // verilator lint_off UNUSEDSIGNAL
  // the upper half holds chunks 2 and 3 of a 56-bit accumulator
  reg [HALF_W-1:0] x_hi_s3;
  reg [HALF_W-1:0] y_hi_s3;
  // verilator lint_on UNUSEDSIGNAL
  reg [PROD_W-1:0] px_s4;
  reg [PROD_W-1:0] py_s4;
  reg [2:0] gt_s5;
  reg [2:0] eq_s5;
  reg [PROD_W-1:0] px_s5;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= {LAT{1'b0}};
    end else begin
      cmp_valid_q <= {cmp_valid_q[LAT-2:0], cmp_in_valid};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LAT; i = i + 1) begin
        cmp_ctrl_q[i] <= {CTRL_W{1'b0}};
      end
    end else begin
      cmp_ctrl_q[0] <= cmp_in_side[SIDE_W-1-:CTRL_W];
      for (i = 1; i < LAT; i = i + 1) begin
        cmp_ctrl_q[i] <= cmp_ctrl_q[i-1];
      end
    end
  end

  always @(posedge clk) begin
    cmp_data_q[0] <= cmp_in_side[SIDE_W-CTRL_W-1:0];
    for (i = 1; i < LAT; i = i + 1) begin
      cmp_data_q[i] <= cmp_data_q[i-1];
    end
  end

  assign cmp_out_valid = cmp_valid_q[LAT-1];
  assign cmp_out_side  = {cmp_ctrl_q[LAT-1], cmp_data_q[LAT-1]};

  // Partial products, unsigned operands in signed multipliers
  genvar c;

  generate
    for (c = 0; c < NCHUNK; c = c + 1) begin : g_pp
      bz_mul #(
          .A_W(CHUNK_W + 1),
          .B_W(PC_LIMIT_W + 1)
      ) u_x (
          .clk  (clk),
          .mul_a({1'b0, cmp_x_ext[CHUNK_W*c+:CHUNK_W]}),
          .mul_b({1'b0, cmp_y_lim}),
          .mul_p(pp_x[c])
      );

      bz_mul #(
          .A_W(CHUNK_W + 1),
          .B_W(PC_LIMIT_W + 1)
      ) u_y (
          .clk  (clk),
          .mul_a({1'b0, cmp_y_ext[CHUNK_W*c+:CHUNK_W]}),
          .mul_b({1'b0, cmp_x_lim}),
          .mul_p(pp_y[c])
      );
    end
  endgenerate

  // Partial sums, then the products
  always @(posedge clk) begin
    x_lo_s3 <= {{(HALF_W - PP_W) {1'b0}}, pp_x[0]} + {pp_x[1][HALF_W-CHUNK_W-1:0], {CHUNK_W{1'b0}}};
    x_hi_s3 <= {{(HALF_W - PP_W) {1'b0}}, pp_x[2]} + {pp_x[3][HALF_W-CHUNK_W-1:0], {CHUNK_W{1'b0}}};
    y_lo_s3 <= {{(HALF_W - PP_W) {1'b0}}, pp_y[0]} + {pp_y[1][HALF_W-CHUNK_W-1:0], {CHUNK_W{1'b0}}};
    y_hi_s3 <= {{(HALF_W - PP_W) {1'b0}}, pp_y[2]} + {pp_y[3][HALF_W-CHUNK_W-1:0], {CHUNK_W{1'b0}}};
  end

  always @(posedge clk) begin
    px_s4 <= {{(PROD_W - HALF_W) {1'b0}}, x_lo_s3} +
        {x_hi_s3[PROD_W-2*CHUNK_W-1:0], {(2 * CHUNK_W) {1'b0}}};
    py_s4 <= {{(PROD_W - HALF_W) {1'b0}}, y_lo_s3} +
        {y_hi_s3[PROD_W-2*CHUNK_W-1:0], {(2 * CHUNK_W) {1'b0}}};
  end

  // Compare in three parts
  always @(posedge clk) begin
    for (i = 0; i < 3; i = i + 1) begin
      gt_s5[i] <= py_s4[PART_W*i+:PART_W] > px_s4[PART_W*i+:PART_W];
      eq_s5[i] <= py_s4[PART_W*i+:PART_W] == px_s4[PART_W*i+:PART_W];
    end
    px_s5 <= px_s4;
  end

  always @(posedge clk) begin
    cmp_gt <= gt_s5[2] || (eq_s5[2] && gt_s5[1]) || (eq_s5[2] && eq_s5[1] && gt_s5[0]);
    cmp_eq <= (eq_s5 == 3'b111);
    cmp_px <= px_s5;
  end

endmodule
