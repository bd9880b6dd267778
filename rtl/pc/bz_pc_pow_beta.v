// beta step of a prepared slot. A sweep reads the accumulators and the
// committed limits one antenna a cycle. The first sweep finds the limiting
// antenna by cross-multiplication in eight interleaved lanes, whose winners
// are then merged in a tree of three levels. The inverse square root gives
// beta, and each further sweep checks every antenna exactly. The first
// failure stops the sweep, and beta steps down one code for the next one.
module bz_pc_pow_beta (
    clk,
    rst_n,
    beta_start,
    beta_r,
    beta_ncode,
    beta_acc_rd_en,
    beta_acc_rd_idx,
    acc_rd_data,
    pow_beta_busy,
    pow_limit_idx,
    ctl_limit,
    beta_done,
    beta_bm,
    beta_be,
    beta_ant
);

  `include "bz_pc_defs.vh"

  localparam integer NLANE = 8;
  localparam integer EX_W = 10;
  localparam integer LANE_W = 3;
  localparam integer SIDE_W = LANE_W + PC_ANT_IDX_W + PC_ACC_W + PC_LIMIT_W;
  localparam integer SQ_W = 2 * PC_BM_W;
  localparam integer CNT_W = 4;
  localparam integer RSH_W = 5;
  localparam integer LSH_W = 7;
  localparam integer SETUP_CYCLES = 3;
  localparam signed [EX_W-1:0] N_LOG_BASE = 10'sd6;
  localparam signed [EX_W-1:0] RSH_MAX = 10'sd16;
  localparam signed [EX_W-1:0] LSH_ALL = 10'sd88;
  localparam [PC_ANT_IDX_W-1:0] LAST_ANT = 6'd63;
  localparam [1:0] LAST_LEVEL = 2'd2;

  // Step states
  localparam [2:0] B_IDLE = 3'd0;
  localparam [2:0] B_SCAN = 3'd1;
  localparam [2:0] B_MERGE = 3'd2;
  localparam [2:0] B_XP = 3'd3;
  localparam [2:0] B_RSQ = 3'd4;
  localparam [2:0] B_SETUP = 3'd5;
  localparam [2:0] B_CHECK = 3'd6;
  localparam [2:0] B_DONE = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire beta_start;
  input wire [PC_R_W-1:0] beta_r;
  input wire [PC_NCODE_W-1:0] beta_ncode;
  output wire beta_acc_rd_en;
  output wire [PC_ANT_IDX_W-1:0] beta_acc_rd_idx;
  input wire [PC_ACC_W-1:0] acc_rd_data;
  output wire pow_beta_busy;
  output wire [PC_ANT_IDX_W-1:0] pow_limit_idx;
  input wire [PC_LIMIT_W-1:0] ctl_limit;
  output wire beta_done;
  output wire [PC_BM_W-1:0] beta_bm;
  output wire [PC_BE_W-1:0] beta_be;
  output wire [PC_ANT_IDX_W-1:0] beta_ant;

  reg [2:0] beta_state_q;
  reg signed [EX_W-1:0] beta_ex_q;

  // Sweep of the accumulators and limits
  reg beta_sweep_q;
  reg [PC_ANT_IDX_W-1:0] beta_sweep_idx_q;
  reg [PC_ANT_IDX_W-1:0] beta_lim_idx_q;
  reg [1:0] beta_dat_valid_q;
  reg [PC_ANT_IDX_W-1:0] beta_dat_idx_q[0:1];
  wire beta_sweep_go;
  wire beta_dat_valid;
  wire [PC_ANT_IDX_W-1:0] beta_dat_idx;
  wire [2:0] beta_dat_lane;

  // Lane winners, merged down into lane 0
  reg [PC_ACC_W-1:0] beta_cand_acc_q[0:NLANE-1];
  reg [PC_LIMIT_W-1:0] beta_cand_lim_q[0:NLANE-1];
  reg [PC_ANT_IDX_W-1:0] beta_cand_idx_q[0:NLANE-1];
  reg [1:0] beta_level_q;
  reg [2:0] beta_pair_q;
  reg beta_wait_q;
  wire [2:0] beta_pairs;
  wire beta_merge_issue;
  wire [LANE_W-1:0] beta_merge_x;
  wire [LANE_W-1:0] beta_merge_y;
  wire beta_level_end;

  // Cross-multiplication
  reg beta_cmp_valid;
  reg [PC_ACC_W-1:0] beta_cmp_x_acc;
  reg [PC_LIMIT_W-1:0] beta_cmp_x_lim;
  reg [SIDE_W-1:0] beta_cmp_side;
  reg [CNT_W-1:0] beta_cmp_flight_q;
  wire beta_cmp_out_valid;
  wire [SIDE_W-1:0] beta_cmp_out_side;
  wire beta_cmp_gt;
  wire beta_cmp_eq;
  wire [PC_ACC_W+PC_LIMIT_W-1:0] beta_cmp_px;
  wire [PC_ANT_IDX_W-1:0] beta_res_idx;
  wire [PC_ACC_W-1:0] beta_res_acc;
  wire [PC_LIMIT_W-1:0] beta_res_lim;
  wire [LANE_W-1:0] beta_res_lane;
  wire beta_merge_win;

  // Inverse square root
  wire beta_rsq_in_valid;
  wire beta_rsq_out_valid;
  wire [PC_BM_W-1:0] beta_rsq_bm;
  wire [PC_BE_W-1:0] beta_rsq_be;

  // beta and the check rounds
  reg [PC_BM_W-1:0] beta_bm_q;
  reg signed [PC_BE_W-1:0] beta_be_q;
  reg [1:0] beta_setup_cnt_q;
  reg beta_right_q;
  reg [RSH_W-1:0] beta_rsh_q;
  reg [LSH_W-1:0] beta_lsh_q;
  reg beta_all_pass_q;
  reg beta_fail_q;
  reg [CNT_W-1:0] beta_chk_flight_q;
  // verilator lint_off UNUSEDSIGNAL
  // bm^2 is below 2^32
  wire signed [SQ_W+1:0] beta_sq;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [EX_W-1:0] beta_z;
  wire signed [EX_W-1:0] beta_z_neg;
  wire beta_chk_out_valid;
  wire beta_chk_fail;
  wire beta_round_end;
  wire [PC_BM_W-1:0] beta_bm_dec;
  wire beta_all_zero;
  wire beta_stop;

  // Sweep: index, then data two cycles later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_sweep_q <= 1'b0;
      beta_sweep_idx_q <= {PC_ANT_IDX_W{1'b0}};
      beta_dat_valid_q <= 2'b00;
    end else begin
      if (beta_sweep_go) begin
        beta_sweep_q <= 1'b1;
      end else if (beta_sweep_q && ((beta_sweep_idx_q == LAST_ANT) || beta_stop)) begin
        beta_sweep_q <= 1'b0;
      end
      if (beta_sweep_go) begin
        beta_sweep_idx_q <= {PC_ANT_IDX_W{1'b0}};
      end else if (beta_sweep_q) begin
        beta_sweep_idx_q <= beta_sweep_idx_q + 1'b1;
      end
      beta_dat_valid_q <= {beta_dat_valid_q[0], beta_sweep_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_lim_idx_q <= {PC_ANT_IDX_W{1'b0}};
      beta_dat_idx_q[0] <= {PC_ANT_IDX_W{1'b0}};
      beta_dat_idx_q[1] <= {PC_ANT_IDX_W{1'b0}};
    end else begin
      beta_lim_idx_q <= beta_sweep_idx_q;
      beta_dat_idx_q[0] <= beta_sweep_idx_q;
      beta_dat_idx_q[1] <= beta_dat_idx_q[0];
    end
  end

  assign beta_acc_rd_en = beta_sweep_q;
  assign beta_acc_rd_idx = beta_sweep_idx_q;
  assign pow_limit_idx = beta_lim_idx_q;
  assign beta_dat_valid = beta_dat_valid_q[1];
  assign beta_dat_idx = beta_dat_idx_q[1];
  assign beta_dat_lane = beta_dat_idx[2:0];

  // Step sequence
  assign beta_sweep_go = ((beta_state_q == B_IDLE) && beta_start) ||
      ((beta_state_q == B_SETUP) && (beta_setup_cnt_q == SETUP_CYCLES[1:0]));
  assign beta_round_end = !beta_sweep_q && !beta_dat_valid_q[0] && !beta_dat_valid &&
      (beta_cmp_flight_q == {CNT_W{1'b0}}) && (beta_chk_flight_q == {CNT_W{1'b0}});
  assign beta_all_zero = (beta_cand_acc_q[0] == {PC_ACC_W{1'b0}});
  assign beta_stop = (beta_state_q == B_CHECK) && beta_chk_out_valid && beta_chk_fail;

  // Merge level l compares lanes 2^(l+1) i and 2^(l+1) i + 2^l, i below
  // 4 / 2^l, and keeps the winner in the lower lane
  assign beta_pairs = 3'd4 >> beta_level_q;
  assign beta_merge_issue = (beta_state_q == B_MERGE) && (beta_pair_q < beta_pairs);
  assign beta_merge_x = beta_pair_q << (beta_level_q + 1'b1);
  assign beta_merge_y = beta_merge_x + (3'd1 << beta_level_q);
  assign beta_level_end = !beta_merge_issue && (beta_cmp_flight_q == {CNT_W{1'b0}}) &&
      !beta_cmp_out_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_state_q <= B_IDLE;
      beta_level_q <= 2'd0;
      beta_pair_q <= 3'd0;
      beta_wait_q <= 1'b0;
      beta_setup_cnt_q <= 2'd0;
    end else begin
      case (beta_state_q)
        B_IDLE: begin
          if (beta_start) begin
            beta_state_q <= B_SCAN;
          end
        end
        B_SCAN: begin
          if (beta_round_end) begin
            beta_state_q <= B_MERGE;
            beta_level_q <= 2'd0;
            beta_pair_q  <= 3'd0;
            beta_wait_q  <= 1'b0;
          end
        end
        B_MERGE: begin
          if (beta_merge_issue) begin
            beta_pair_q <= beta_pair_q + 1'b1;
          end else if (beta_level_end) begin
            beta_pair_q  <= 3'd0;
            beta_level_q <= beta_level_q + 1'b1;
            if (beta_level_q == LAST_LEVEL) begin
              beta_state_q <= B_XP;
            end
          end
        end
        B_XP: begin
          if (beta_all_zero) begin
            beta_state_q <= B_DONE;
          end else if (!beta_wait_q) begin
            beta_wait_q <= 1'b1;
          end else if (beta_cmp_out_valid) begin
            beta_wait_q  <= 1'b0;
            beta_state_q <= B_RSQ;
          end
        end
        B_RSQ: begin
          if (beta_rsq_out_valid) begin
            beta_state_q <= B_SETUP;
            beta_setup_cnt_q <= 2'd0;
          end
        end
        B_SETUP: begin
          beta_setup_cnt_q <= beta_setup_cnt_q + 1'b1;
          if (beta_setup_cnt_q == SETUP_CYCLES[1:0]) begin
            beta_state_q <= B_CHECK;
          end
        end
        B_CHECK: begin
          if (beta_round_end) begin
            beta_state_q <= beta_fail_q ? B_SETUP : B_DONE;
            beta_setup_cnt_q <= 2'd0;
          end
        end
        default: begin
          beta_state_q <= B_IDLE;
        end
      endcase
    end
  end

  // ex = R + 2 - n
  always @(posedge clk) begin
    if (beta_start) begin
      beta_ex_q <= $signed({{(EX_W - PC_R_W) {beta_r[PC_R_W-1]}}, beta_r}) + 10'sd2 - N_LOG_BASE -
          $signed({{(EX_W - PC_NCODE_W) {1'b0}}, beta_ncode});
    end
  end

  // Compare issue: lane winners during the scan, then the merge, then Xp
  always @(*) begin
    beta_cmp_valid = 1'b0;
    beta_cmp_x_acc = beta_cand_acc_q[beta_dat_lane];
    beta_cmp_x_lim = beta_cand_lim_q[beta_dat_lane];
    beta_cmp_side  = {beta_dat_lane, beta_dat_idx, acc_rd_data, ctl_limit};
    case (beta_state_q)
      B_SCAN: begin
        beta_cmp_valid = beta_dat_valid && (beta_dat_idx[PC_ANT_IDX_W-1:3] != 3'd0);
      end
      B_MERGE: begin
        beta_cmp_valid = beta_merge_issue;
        beta_cmp_x_acc = beta_cand_acc_q[beta_merge_x];
        beta_cmp_x_lim = beta_cand_lim_q[beta_merge_x];
        beta_cmp_side = {
          beta_merge_x,
          beta_cand_idx_q[beta_merge_y],
          beta_cand_acc_q[beta_merge_y],
          beta_cand_lim_q[beta_merge_y]
        };
      end
      B_XP: begin
        beta_cmp_valid = !beta_wait_q && !beta_all_zero;
        beta_cmp_x_acc = beta_cand_acc_q[0];
        beta_cmp_x_lim = beta_cand_lim_q[0];
        beta_cmp_side  = {3'd0, beta_cand_idx_q[0], beta_cand_acc_q[0], beta_cand_lim_q[0]};
      end
      default: begin
        beta_cmp_valid = 1'b0;
      end
    endcase
  end

  bz_pc_pow_cmp #(
      .SIDE_W(SIDE_W),
      .CTRL_W(LANE_W + PC_ANT_IDX_W)
  ) u_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_in_valid (beta_cmp_valid),
      .cmp_in_side  (beta_cmp_side),
      .cmp_x_acc    (beta_cmp_x_acc),
      .cmp_x_lim    (beta_cmp_x_lim),
      .cmp_y_acc    (beta_cmp_side[PC_LIMIT_W+:PC_ACC_W]),
      .cmp_y_lim    (beta_cmp_side[PC_LIMIT_W-1:0]),
      .cmp_out_valid(beta_cmp_out_valid),
      .cmp_out_side (beta_cmp_out_side),
      .cmp_gt       (beta_cmp_gt),
      .cmp_eq       (beta_cmp_eq),
      .cmp_px       (beta_cmp_px)
  );

  assign beta_res_lane = beta_cmp_out_side[SIDE_W-1-:LANE_W];
  assign beta_res_idx = beta_cmp_out_side[PC_ACC_W+PC_LIMIT_W+:PC_ANT_IDX_W];
  assign beta_res_acc = beta_cmp_out_side[PC_LIMIT_W+:PC_ACC_W];
  assign beta_res_lim = beta_cmp_out_side[PC_LIMIT_W-1:0];
  assign beta_merge_win = beta_cmp_gt ||
      (beta_cmp_eq && (beta_res_idx < beta_cand_idx_q[beta_res_lane]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_cmp_flight_q <= {CNT_W{1'b0}};
    end else if (beta_cmp_valid && !beta_cmp_out_valid) begin
      beta_cmp_flight_q <= beta_cmp_flight_q + 1'b1;
    end else if (!beta_cmp_valid && beta_cmp_out_valid) begin
      beta_cmp_flight_q <= beta_cmp_flight_q - 1'b1;
    end
  end

  // Lane winners. Ties keep the lower index: within a lane the earlier
  // antenna, in the merge by the index itself.
  always @(posedge clk) begin
    if ((beta_state_q == B_SCAN) && beta_dat_valid &&
        (beta_dat_idx[PC_ANT_IDX_W-1:3] == 3'd0)) begin
      beta_cand_acc_q[beta_dat_lane] <= acc_rd_data;
      beta_cand_lim_q[beta_dat_lane] <= ctl_limit;
    end
    if ((beta_state_q == B_SCAN) && beta_cmp_out_valid && beta_cmp_gt) begin
      beta_cand_acc_q[beta_res_lane] <= beta_res_acc;
      beta_cand_lim_q[beta_res_lane] <= beta_res_lim;
    end
    if ((beta_state_q == B_MERGE) && beta_cmp_out_valid && beta_merge_win) begin
      beta_cand_acc_q[beta_res_lane] <= beta_res_acc;
      beta_cand_lim_q[beta_res_lane] <= beta_res_lim;
    end
  end

  integer lane;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < NLANE; lane = lane + 1) begin
        beta_cand_idx_q[lane] <= {PC_ANT_IDX_W{1'b0}};
      end
    end else begin
      if ((beta_state_q == B_SCAN) && beta_dat_valid &&
          (beta_dat_idx[PC_ANT_IDX_W-1:3] == 3'd0)) begin
        beta_cand_idx_q[beta_dat_lane] <= beta_dat_idx;
      end
      if ((beta_state_q == B_SCAN) && beta_cmp_out_valid && beta_cmp_gt) begin
        beta_cand_idx_q[beta_res_lane] <= beta_res_idx;
      end
      if ((beta_state_q == B_MERGE) && beta_cmp_out_valid && beta_merge_win) begin
        beta_cand_idx_q[beta_res_lane] <= beta_res_idx;
      end
    end
  end

  // Inverse square root of Xp
  assign beta_rsq_in_valid = (beta_state_q == B_XP) && beta_cmp_out_valid;

  bz_pc_pow_rsqrt u_rsqrt (
      .clk          (clk),
      .rst_n        (rst_n),
      .rsq_in_valid (beta_rsq_in_valid),
      .rsq_in_xp    (beta_cmp_px),
      .rsq_in_ex    (beta_ex_q),
      .rsq_in_lim   (beta_cand_lim_q[0]),
      .rsq_out_valid(beta_rsq_out_valid),
      .rsq_out_bm   (beta_rsq_bm),
      .rsq_out_be   (beta_rsq_be)
  );

  // beta, one code lower after a failed round
  assign beta_bm_dec = beta_bm_q - 1'b1;

  always @(posedge clk) begin
    if ((beta_state_q == B_XP) && beta_all_zero) begin
      beta_bm_q <= PC_BM_MAX;
      beta_be_q <= PC_BE_MAX;
    end else if ((beta_state_q == B_RSQ) && beta_rsq_out_valid) begin
      beta_bm_q <= beta_rsq_bm;
      beta_be_q <= beta_rsq_be;
    end else if ((beta_state_q == B_CHECK) && beta_round_end && beta_fail_q) begin
      if (beta_bm_dec[PC_BM_W-1]) begin
        beta_bm_q <= beta_bm_dec;
      end else begin
        beta_bm_q <= PC_BM_MAX;
        beta_be_q <= beta_be_q - 1'b1;
      end
    end
  end

  // Round constants: bm^2 and the shift of P by z = 2 be + R + 2 - n
  bz_mul #(
      .A_W(PC_BM_W + 1),
      .B_W(PC_BM_W + 1)
  ) u_sq (
      .clk  (clk),
      .mul_a({1'b0, beta_bm_q}),
      .mul_b({1'b0, beta_bm_q}),
      .mul_p(beta_sq)
  );

  assign beta_z = $signed(
      {{(EX_W - PC_BE_W - 1) {beta_be_q[PC_BE_W-1]}}, beta_be_q, 1'b0}
  ) + beta_ex_q;
  assign beta_z_neg = -beta_z;

  always @(posedge clk) begin
    beta_right_q <= !beta_z[EX_W-1];
    beta_rsh_q <= (beta_z > RSH_MAX) ? RSH_MAX[RSH_W-1:0] : beta_z[RSH_W-1:0];
    beta_lsh_q <= beta_z_neg[LSH_W-1:0];
    beta_all_pass_q <= beta_z[EX_W-1] && (beta_z_neg >= LSH_ALL);
  end

  // Check rounds
  bz_pc_pow_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .chk_in_valid ((beta_state_q == B_CHECK) && beta_dat_valid),
      .chk_in_acc   (acc_rd_data),
      .chk_in_lim   (ctl_limit),
      .chk_sq       (beta_sq[SQ_W-1:0]),
      .chk_right    (beta_right_q),
      .chk_rsh      (beta_rsh_q),
      .chk_lsh      (beta_lsh_q),
      .chk_all_pass (beta_all_pass_q),
      .chk_out_valid(beta_chk_out_valid),
      .chk_fail     (beta_chk_fail)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_chk_flight_q <= {CNT_W{1'b0}};
      beta_fail_q <= 1'b0;
    end else begin
      if (beta_state_q == B_SETUP) begin
        beta_fail_q <= 1'b0;
      end else if (beta_chk_out_valid && beta_chk_fail) begin
        beta_fail_q <= 1'b1;
      end
      if (((beta_state_q == B_CHECK) && beta_dat_valid) && !beta_chk_out_valid) begin
        beta_chk_flight_q <= beta_chk_flight_q + 1'b1;
      end else if (!((beta_state_q == B_CHECK) && beta_dat_valid) && beta_chk_out_valid) begin
        beta_chk_flight_q <= beta_chk_flight_q - 1'b1;
      end
    end
  end

  // Result
  assign pow_beta_busy = (beta_state_q != B_IDLE);
  assign beta_done = (beta_state_q == B_DONE);
  assign beta_bm = beta_bm_q;
  assign beta_be = beta_be_q;
  assign beta_ant = beta_all_zero ? {PC_ANT_IDX_W{1'b0}} : beta_cand_idx_q[0];

endmodule
