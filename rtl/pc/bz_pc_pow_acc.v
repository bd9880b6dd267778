// The 64 power accumulators of the slot being prepared. Each antenna's pw
// is added as acc = fl(acc, d1) + fl(pw 2^8, d2) with the subcarrier's two
// shifts, the first subcarrier of a slot starting from zero. The beta step
// reads the same registers through the shared two-stage read mux.
module bz_pc_pow_acc (
    clk,
    rst_n,
    acc_in_valid,
    acc_in_idx,
    acc_in_pw,
    acc_in_d1,
    acc_in_d1_zero,
    acc_in_d2,
    acc_in_d2_zero,
    acc_in_fresh,
    acc_in_last,
    acc_rd_en,
    acc_rd_idx,
    acc_rd_data,
    acc_busy,
    acc_last_done
);

  `include "bz_pc_defs.vh"

  localparam integer PW_W = 39;
  localparam integer SH_W = 6;
  localparam integer PW_SCALE = 8;
  localparam integer NGRP = 8;

  input wire clk;
  input wire rst_n;
  input wire acc_in_valid;
  input wire [PC_ANT_IDX_W-1:0] acc_in_idx;
  input wire [PW_W-1:0] acc_in_pw;
  input wire [SH_W-1:0] acc_in_d1;
  input wire acc_in_d1_zero;
  input wire [SH_W-1:0] acc_in_d2;
  input wire acc_in_d2_zero;
  input wire acc_in_fresh;
  input wire acc_in_last;
  input wire acc_rd_en;
  input wire [PC_ANT_IDX_W-1:0] acc_rd_idx;
  output wire [PC_ACC_W-1:0] acc_rd_data;
  output wire acc_busy;
  output wire acc_last_done;

  reg [PC_ACC_W-1:0] acc_q[0:PC_NANT-1];

  // Update pipeline: mux 1, mux 2, shifts, add, write
  reg [3:0] acc_valid_q;
  reg acc_last_q[0:3];
  reg [PC_ANT_IDX_W-1:0] acc_idx_q[0:3];
  reg [PW_W-1:0] acc_pw_q[0:1];
  reg [SH_W-1:0] acc_d1_q[0:1];
  reg [SH_W-1:0] acc_d2_q[0:1];
  reg acc_d1_zero_q[0:1];
  reg acc_d2_zero_q[0:1];

  reg [PC_ANT_IDX_W-1:3] acc_idx_rd_q;
  reg [PC_ACC_W-1:0] acc_grp_m1[0:NGRP-1];
  reg [PC_ACC_W-1:0] acc_old_m2;
  reg [PC_ACC_W-1:0] acc_old_s3;
  reg [PC_ACC_W-1:0] acc_new_s3;
  reg [PC_ACC_W-1:0] acc_sum_s4;

  wire [PC_ANT_IDX_W-1:0] acc_addr;
  wire [PC_ACC_W-1:0] acc_pw_wide;

  integer i;

  // Pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 4'd0;
    end else begin
      acc_valid_q <= {acc_valid_q[2:0], acc_in_valid};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 4; i = i + 1) begin
        acc_idx_q[i]  <= {PC_ANT_IDX_W{1'b0}};
        acc_last_q[i] <= 1'b0;
      end
    end else begin
      acc_idx_q[0]  <= acc_in_idx;
      acc_last_q[0] <= acc_in_last;
      for (i = 1; i < 4; i = i + 1) begin
        acc_idx_q[i]  <= acc_idx_q[i-1];
        acc_last_q[i] <= acc_last_q[i-1];
      end
    end
  end

  always @(posedge clk) begin
    acc_pw_q[0] <= acc_in_pw;
    acc_d1_q[0] <= acc_in_d1;
    acc_d2_q[0] <= acc_in_d2;
    acc_d1_zero_q[0] <= acc_in_d1_zero || acc_in_fresh;
    acc_d2_zero_q[0] <= acc_in_d2_zero;
    acc_pw_q[1] <= acc_pw_q[0];
    acc_d1_q[1] <= acc_d1_q[0];
    acc_d2_q[1] <= acc_d2_q[0];
    acc_d1_zero_q[1] <= acc_d1_zero_q[0];
    acc_d2_zero_q[1] <= acc_d2_zero_q[0];
  end

  // Read mux, shared with the beta step
  assign acc_addr = acc_rd_en ? acc_rd_idx : acc_in_idx;

  always @(posedge clk) begin
    for (i = 0; i < NGRP; i = i + 1) begin
      acc_grp_m1[i] <= acc_q[{i[2:0], acc_addr[2:0]}];
    end
  end

  always @(posedge clk) begin
    acc_old_m2 <= acc_grp_m1[acc_idx_rd_q];
  end

  assign acc_rd_data = acc_old_m2;

  // The second mux stage follows whichever address the first one took
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_idx_rd_q <= {(PC_ANT_IDX_W - 3) {1'b0}};
    end else begin
      acc_idx_rd_q <= acc_addr[PC_ANT_IDX_W-1:3];
    end
  end

  // Shifts
  assign acc_pw_wide = {{(PC_ACC_W - PW_W - PW_SCALE) {1'b0}}, acc_pw_q[1], {PW_SCALE{1'b0}}};

  always @(posedge clk) begin
    acc_old_s3 <= acc_d1_zero_q[1] ? {PC_ACC_W{1'b0}} : (acc_old_m2 >> acc_d1_q[1]);
    acc_new_s3 <= acc_d2_zero_q[1] ? {PC_ACC_W{1'b0}} : (acc_pw_wide >> acc_d2_q[1]);
  end

  // Add
  always @(posedge clk) begin
    acc_sum_s4 <= acc_old_s3 + acc_new_s3;
  end

  // Write
  always @(posedge clk) begin
    for (i = 0; i < PC_NANT; i = i + 1) begin
      if (acc_valid_q[3] && (acc_idx_q[3] == i[PC_ANT_IDX_W-1:0])) begin
        acc_q[i] <= acc_sum_s4;
      end
    end
  end

  assign acc_busy = (acc_valid_q != 4'd0) || acc_in_valid;
  assign acc_last_done = acc_valid_q[3] && acc_last_q[3];

endmodule
