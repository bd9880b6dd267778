// Power unit. Subcarrier tokens from the inverse pass through two entries:
// the next one fetches its A word, the current one feeds the power pass one
// antenna a cycle from a two-row buffer of the preparing H plane, so that
// consecutive subcarriers follow without a gap. A slot's last token starts
// the beta step once its last antenna is accumulated, and an abort ends the
// slot with an erased status entry. Tokens wait while a beta step runs.
module bz_pc_pow (
    clk,
    rst_n,
    inv_tok_valid,
    pow_tok_ready,
    inv_tok,
    pow_h_req,
    pow_h_pair,
    pow_h_addr,
    ld_h_gnt,
    ld_h_pow_rdata,
    pow_a_req,
    pow_a_pair,
    pow_a_addr,
    inv_a_gnt,
    inv_a_pow_rdata,
    pow_beta_busy,
    pow_limit_idx,
    ctl_limit,
    pow_stat_valid,
    pow_stat,
    pow_beta_ready,
    pow_bm0,
    pow_be0,
    pow_bm1,
    pow_be1,
    pow_prep_done,
    ld_alloc
);

  `include "bz_pc_defs.vh"

  localparam integer AM_VEC_W = PC_AWORD_W - PC_EA_W;
  localparam integer SW_W = 5;
  localparam integer SH_W = 6;
  localparam integer EXP_W = 10;
  localparam integer PW_W = 39;
  localparam integer SIDE_CTRL_W = PC_ANT_IDX_W + 2;
  localparam integer SIDE_W = SIDE_CTRL_W + 2 * (SH_W + 1);
  localparam integer ROW_W = 3;
  localparam signed [EXP_W-1:0] R_START_W = -10'sd128;
  localparam signed [EXP_W-1:0] SHIFT_ZERO = 10'sd56;
  localparam signed [PC_EA_W:0] SW_BIAS = 8'sd16;
  localparam [PC_ANT_IDX_W-1:0] LAST_ANT = 6'd63;
  localparam [ROW_W-1:0] LAST_ROW = 3'd7;

  input wire clk;
  input wire rst_n;

  // Tokens from the inverse
  input wire inv_tok_valid;
  output wire pow_tok_ready;
  input wire [PC_TOK_W-1:0] inv_tok;

  // H plane port
  output wire pow_h_req;
  output wire pow_h_pair;
  output wire [PC_HADDR_W-1:0] pow_h_addr;
  input wire ld_h_gnt;
  input wire [PC_HROW_W-1:0] ld_h_pow_rdata;

  // A buffer port
  output wire pow_a_req;
  output wire pow_a_pair;
  output wire [PC_AADDR_W-1:0] pow_a_addr;
  input wire inv_a_gnt;
  input wire [PC_AWORD_W-1:0] inv_a_pow_rdata;

  // Committed limits and status
  output wire pow_beta_busy;
  output wire [PC_ANT_IDX_W-1:0] pow_limit_idx;
  input wire [PC_LIMIT_W-1:0] ctl_limit;
  output reg pow_stat_valid;
  output reg [PC_ST_W-1:0] pow_stat;

  // beta of each pair
  output reg [PC_NPAIR-1:0] pow_beta_ready;
  output reg [PC_BM_W-1:0] pow_bm0;
  output reg [PC_BE_W-1:0] pow_be0;
  output reg [PC_BM_W-1:0] pow_bm1;
  output reg [PC_BE_W-1:0] pow_be1;
  output reg [PC_NPAIR-1:0] pow_prep_done;
  input wire [PC_NPAIR-1:0] ld_alloc;

  // Next entry: token and its A word
  reg pow_n_valid_q;
  reg [PC_TOK_W-1:0] pow_n_tok_q;
  reg pow_n_a_sent_q;
  reg pow_n_a_cap_q;
  reg pow_n_a_ok_q;
  reg [ROW_W-1:0] pow_n_rows_q;
  reg pow_n_rows_done_q;
  reg [AM_VEC_W-1:0] pow_n_am_q;
  reg signed [PC_EA_W-1:0] pow_n_ea_q;
  reg [SW_W-1:0] pow_n_sw_q;
  reg signed [EXP_W-1:0] pow_n_t_q;
  reg [1:0] pow_a_gnt_q;
  wire pow_tok_take;
  wire pow_n_abort;
  wire pow_n_ready;
  wire signed [PC_EA_W:0] pow_n_ea_off;
  wire signed [PC_EA_W:0] pow_n_sw_raw;

  // Current entry
  reg pow_c_valid_q;
  reg [PC_TOK_W-1:0] pow_c_tok_q;
  reg [ROW_W-1:0] pow_c_rows_q;
  reg pow_c_rows_done_q;
  reg [AM_VEC_W-1:0] pow_c_am_q;
  reg [SW_W-1:0] pow_c_sw_q;
  reg [SH_W-1:0] pow_c_d1_q;
  reg pow_c_d1_zero_q;
  reg [SH_W-1:0] pow_c_d2_q;
  reg pow_c_d2_zero_q;
  reg [PC_ANT_IDX_W-1:0] pow_c_ant_q;
  wire pow_c_abort;
  wire pow_c_first;
  wire pow_c_last;
  wire pow_shift;
  wire pow_c_retire;
  wire pow_abort_take;

  // Running exponent
  reg signed [EXP_W-1:0] pow_r_q;
  wire signed [EXP_W-1:0] pow_r_old;
  wire signed [EXP_W-1:0] pow_r_new;
  wire signed [EXP_W-1:0] pow_d1;
  wire signed [EXP_W-1:0] pow_d2;

  // Row fetch and the two-row buffer
  reg [1:0] pow_h_gnt_q;
  reg pow_s_valid_q;
  reg [PC_HROW_W-1:0] pow_s_row_q;
  reg [ROW_W-1:0] pow_s_ant_q;
  reg pow_l_valid_q;
  reg [PC_HROW_W-1:0] pow_l_row_q;
  wire pow_f_cur;
  wire pow_f_next;
  wire pow_h_fire;
  wire [1:0] pow_row_count;
  wire pow_row_arrive;
  wire pow_s_finish;
  wire pow_s_from_l;

  // Power pass
  wire pow_issue;
  wire [SIDE_W-1:0] pow_issue_side;
  wire pow_pass_valid;
  wire [SIDE_W-1:0] pow_pass_side;
  wire [PW_W-1:0] pow_pass_pw;
  wire pow_pass_busy;
  wire pow_acc_busy;
  wire pow_acc_last_done;
  wire [PC_ACC_W-1:0] pow_acc_rd_data;

  // Slot end
  reg pow_end_q;
  reg pow_end_pair_q;
  reg [PC_TAG_W-1:0] pow_end_tag_q;
  reg [PC_NCODE_W-1:0] pow_end_ncode_q;
  wire pow_beta_acc_rd_en;
  wire [PC_ANT_IDX_W-1:0] pow_beta_acc_rd_idx;
  wire pow_beta_done;
  wire [PC_BM_W-1:0] pow_beta_bm;
  wire [PC_BE_W-1:0] pow_beta_be;
  wire [PC_ANT_IDX_W-1:0] pow_beta_ant;

  // Next entry
  assign pow_tok_ready = !pow_n_valid_q;
  assign pow_tok_take = inv_tok_valid && pow_tok_ready;
  assign pow_n_abort = pow_n_tok_q[PC_TOK_ABORT_BIT];
  assign pow_n_ready = pow_n_valid_q && (pow_n_abort || pow_n_a_ok_q);

  assign pow_a_req = pow_n_valid_q && !pow_n_abort && !pow_n_a_sent_q;
  assign pow_a_pair = pow_n_tok_q[PC_TOK_PAIR_BIT];
  assign pow_a_addr = pow_n_tok_q[PC_TOK_K_LSB+:PC_AADDR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_n_valid_q <= 1'b0;
      pow_n_a_sent_q <= 1'b0;
      pow_n_a_cap_q <= 1'b0;
      pow_n_a_ok_q <= 1'b0;
      pow_a_gnt_q <= 2'b00;
    end else begin
      pow_a_gnt_q <= {pow_a_gnt_q[0], pow_a_req && inv_a_gnt};
      if (pow_tok_take) begin
        pow_n_valid_q  <= 1'b1;
        pow_n_a_sent_q <= 1'b0;
        pow_n_a_cap_q  <= 1'b0;
        pow_n_a_ok_q   <= 1'b0;
      end else begin
        if (pow_shift) begin
          pow_n_valid_q <= 1'b0;
        end
        if (pow_a_req && inv_a_gnt) begin
          pow_n_a_sent_q <= 1'b1;
        end
        pow_n_a_cap_q <= pow_a_gnt_q[1];
        if (pow_n_a_cap_q) begin
          pow_n_a_ok_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_n_tok_q <= {PC_TOK_W{1'b0}};
    end else if (pow_tok_take) begin
      pow_n_tok_q <= inv_tok;
    end
  end

  always @(posedge clk) begin
    if (pow_a_gnt_q[1]) begin
      pow_n_am_q <= inv_a_pow_rdata[AM_VEC_W-1:0];
      pow_n_ea_q <= inv_a_pow_rdata[PC_A_EA_LSB+:PC_EA_W];
    end
  end

  // sw = max(0, fl(ea - 16, 1)) and t = 2 sw - 2 ea, a cycle after the word
  assign pow_n_ea_off = {pow_n_ea_q[PC_EA_W-1], pow_n_ea_q} - SW_BIAS;
  assign pow_n_sw_raw = pow_n_ea_off >>> 1;

  always @(posedge clk) begin
    if (pow_n_a_cap_q) begin
      pow_n_sw_q <= pow_n_sw_raw[PC_EA_W] ? {SW_W{1'b0}} : pow_n_sw_raw[SW_W-1:0];
      pow_n_t_q <= (pow_n_sw_raw[PC_EA_W] ? {EXP_W{1'b0}} : $signed(
          {{(EXP_W - SW_W - 1) {1'b0}}, pow_n_sw_raw[SW_W-1:0], 1'b0}
      )) - $signed(
          {{(EXP_W - PC_EA_W - 1) {pow_n_ea_q[PC_EA_W-1]}}, pow_n_ea_q, 1'b0}
      );
    end
  end

  // Current entry. The next one moves up when the current one has issued
  // its last antenna or taken its abort, and never while a slot's end is
  // pending.
  assign pow_c_abort = pow_c_tok_q[PC_TOK_ABORT_BIT];
  assign pow_c_first = pow_c_tok_q[PC_TOK_FIRST_BIT];
  assign pow_c_last = pow_c_tok_q[PC_TOK_LAST_BIT];
  assign pow_issue = pow_c_valid_q && !pow_c_abort && pow_s_valid_q;
  assign pow_abort_take = pow_c_valid_q && pow_c_abort && !pow_pass_busy && !pow_acc_busy;
  assign pow_c_retire = (pow_issue && (pow_c_ant_q == LAST_ANT)) || pow_abort_take;
  assign pow_shift = pow_n_ready && !pow_end_q && (!pow_c_valid_q || pow_c_retire) &&
      !(pow_c_retire && pow_c_last && !pow_c_abort);

  // Running exponent of the subcarrier moving up
  assign pow_r_old = pow_n_tok_q[PC_TOK_FIRST_BIT] ? R_START_W : pow_r_q;
  assign pow_r_new = (pow_n_t_q > pow_r_old) ? pow_n_t_q : pow_r_old;
  assign pow_d1 = pow_r_new - pow_r_old;
  assign pow_d2 = pow_r_new - pow_n_t_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_c_valid_q <= 1'b0;
      pow_c_ant_q <= {PC_ANT_IDX_W{1'b0}};
      pow_r_q <= R_START_W;
    end else begin
      if (pow_shift) begin
        pow_c_valid_q <= 1'b1;
        pow_c_ant_q   <= {PC_ANT_IDX_W{1'b0}};
        if (!pow_n_abort) begin
          pow_r_q <= pow_r_new;
        end
      end else begin
        if (pow_c_retire) begin
          pow_c_valid_q <= 1'b0;
        end
        if (pow_issue) begin
          pow_c_ant_q <= pow_c_ant_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_c_tok_q <= {PC_TOK_W{1'b0}};
    end else if (pow_shift) begin
      pow_c_tok_q <= pow_n_tok_q;
    end
  end

  always @(posedge clk) begin
    if (pow_shift) begin
      pow_c_am_q <= pow_n_am_q;
      pow_c_sw_q <= pow_n_sw_q;
      pow_c_d1_q <= pow_d1[SH_W-1:0];
      pow_c_d1_zero_q <= (pow_d1 >= SHIFT_ZERO);
      pow_c_d2_q <= pow_d2[SH_W-1:0];
      pow_c_d2_zero_q <= (pow_d2 >= SHIFT_ZERO);
    end
  end

  // Row requests, the current entry's rows first
  assign pow_f_cur = pow_c_valid_q && !pow_c_abort && !pow_c_rows_done_q;
  assign pow_f_next = !pow_f_cur && pow_n_valid_q && !pow_n_abort && !pow_n_rows_done_q;
  assign pow_row_count = {1'b0, pow_s_valid_q} + {1'b0, pow_l_valid_q} +
      {1'b0, pow_h_gnt_q[0]} + {1'b0, pow_h_gnt_q[1]};
  assign pow_h_req = (pow_f_cur || pow_f_next) && (pow_row_count < 2'd2);
  assign pow_h_pair = pow_f_cur ? pow_c_tok_q[PC_TOK_PAIR_BIT] : pow_n_tok_q[PC_TOK_PAIR_BIT];
  assign pow_h_addr = pow_f_cur ?
      {pow_c_tok_q[PC_TOK_K_LSB+:PC_AADDR_W], pow_c_rows_q} :
      {pow_n_tok_q[PC_TOK_K_LSB+:PC_AADDR_W], pow_n_rows_q};
  assign pow_h_fire = pow_h_req && ld_h_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_h_gnt_q <= 2'b00;
      pow_c_rows_q <= {ROW_W{1'b0}};
      pow_c_rows_done_q <= 1'b0;
      pow_n_rows_q <= {ROW_W{1'b0}};
      pow_n_rows_done_q <= 1'b0;
    end else begin
      pow_h_gnt_q <= {pow_h_gnt_q[0], pow_h_fire};

      // Row counts move up with the entry
      if (pow_shift) begin
        pow_c_rows_q <= pow_n_rows_q + {{(ROW_W - 1) {1'b0}}, pow_h_fire && pow_f_next};
        pow_c_rows_done_q <= pow_n_rows_done_q ||
            (pow_h_fire && pow_f_next && (pow_n_rows_q == LAST_ROW));
      end else if (pow_h_fire && pow_f_cur) begin
        pow_c_rows_q <= pow_c_rows_q + 1'b1;
        pow_c_rows_done_q <= (pow_c_rows_q == LAST_ROW);
      end

      if (pow_tok_take || pow_shift) begin
        pow_n_rows_q <= {ROW_W{1'b0}};
        pow_n_rows_done_q <= 1'b0;
      end else if (pow_h_fire && pow_f_next) begin
        pow_n_rows_q <= pow_n_rows_q + 1'b1;
        pow_n_rows_done_q <= (pow_n_rows_q == LAST_ROW);
      end
    end
  end

  // Row buffer: every row lands in L, whose register takes the read data
  // with nothing in front, and moves to S, which is shifted one antenna a
  // cycle. The row count keeps a row from landing on a full L.
  assign pow_row_arrive = pow_h_gnt_q[1];
  assign pow_s_finish   = pow_issue && (pow_s_ant_q == LAST_ROW);
  assign pow_s_from_l   = pow_l_valid_q && (!pow_s_valid_q || pow_s_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_s_valid_q <= 1'b0;
      pow_s_ant_q   <= {ROW_W{1'b0}};
      pow_l_valid_q <= 1'b0;
    end else begin
      if (pow_s_from_l) begin
        pow_s_valid_q <= 1'b1;
        pow_s_ant_q   <= {ROW_W{1'b0}};
      end else if (pow_s_finish) begin
        pow_s_valid_q <= 1'b0;
      end else if (pow_issue) begin
        pow_s_ant_q <= pow_s_ant_q + 1'b1;
      end
      if (pow_row_arrive) begin
        pow_l_valid_q <= 1'b1;
      end else if (pow_s_from_l) begin
        pow_l_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pow_s_from_l) begin
      pow_s_row_q <= pow_l_row_q;
    end else if (pow_issue) begin
      pow_s_row_q <= {{PC_HWORD_W{1'b0}}, pow_s_row_q[PC_HROW_W-1:PC_HWORD_W]};
    end
    if (pow_row_arrive) begin
      pow_l_row_q <= ld_h_pow_rdata;
    end
  end

  // Power pass and accumulators. The index and the first and last flags
  // lead the side word because the pass resets only its upper bits.
  assign pow_issue_side = {
    pow_c_ant_q,
    pow_c_first,
    pow_c_last && (pow_c_ant_q == LAST_ANT),
    pow_c_d1_zero_q,
    pow_c_d1_q,
    pow_c_d2_zero_q,
    pow_c_d2_q
  };

  bz_pc_pow_pass #(
      .SIDE_W(SIDE_W),
      .CTRL_W(SIDE_CTRL_W)
  ) u_pass (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_in_valid (pow_issue),
      .pass_in_side  (pow_issue_side),
      .pass_in_h     (pow_s_row_q[PC_HWORD_W-1:0]),
      .pass_in_am    (pow_c_am_q),
      .pass_in_sw    (pow_c_sw_q),
      .pass_out_valid(pow_pass_valid),
      .pass_out_side (pow_pass_side),
      .pass_out_pw   (pow_pass_pw),
      .pass_busy     (pow_pass_busy)
  );

  bz_pc_pow_acc u_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_in_valid  (pow_pass_valid),
      .acc_in_idx    (pow_pass_side[SIDE_W-1-:PC_ANT_IDX_W]),
      .acc_in_pw     (pow_pass_pw),
      .acc_in_d1     (pow_pass_side[2*SH_W:SH_W+1]),
      .acc_in_d1_zero(pow_pass_side[2*SH_W+1]),
      .acc_in_d2     (pow_pass_side[SH_W-1:0]),
      .acc_in_d2_zero(pow_pass_side[SH_W]),
      .acc_in_fresh  (pow_pass_side[SIDE_W-PC_ANT_IDX_W-1]),
      .acc_in_last   (pow_pass_side[SIDE_W-PC_ANT_IDX_W-2]),
      .acc_rd_en     (pow_beta_acc_rd_en),
      .acc_rd_idx    (pow_beta_acc_rd_idx),
      .acc_rd_data   (pow_acc_rd_data),
      .acc_busy      (pow_acc_busy),
      .acc_last_done (pow_acc_last_done)
  );

  // Slot end: the last token's slot waits here through its beta step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_end_q <= 1'b0;
    end else if (pow_c_retire && pow_c_last && !pow_c_abort) begin
      pow_end_q <= 1'b1;
    end else if (pow_beta_done) begin
      pow_end_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_end_pair_q  <= 1'b0;
      pow_end_tag_q   <= {PC_TAG_W{1'b0}};
      pow_end_ncode_q <= {PC_NCODE_W{1'b0}};
    end else if (pow_c_retire && pow_c_last && !pow_c_abort) begin
      pow_end_pair_q  <= pow_c_tok_q[PC_TOK_PAIR_BIT];
      pow_end_tag_q   <= pow_c_tok_q[PC_TOK_TAG_LSB+:PC_TAG_W];
      pow_end_ncode_q <= pow_c_tok_q[PC_TOK_NCODE_LSB+:PC_NCODE_W];
    end
  end

  bz_pc_pow_beta u_beta (
      .clk            (clk),
      .rst_n          (rst_n),
      .beta_start     (pow_acc_last_done),
      .beta_r         (pow_r_q[PC_R_W-1:0]),
      .beta_ncode     (pow_end_ncode_q),
      .beta_acc_rd_en (pow_beta_acc_rd_en),
      .beta_acc_rd_idx(pow_beta_acc_rd_idx),
      .acc_rd_data    (pow_acc_rd_data),
      .pow_beta_busy  (pow_beta_busy),
      .pow_limit_idx  (pow_limit_idx),
      .ctl_limit      (ctl_limit),
      .beta_done      (pow_beta_done),
      .beta_bm        (pow_beta_bm),
      .beta_be        (pow_beta_be),
      .beta_ant       (pow_beta_ant)
  );

  // Status, beta of the pair and the end of preparation. An abort with
  // first set is a skipped slot, which holds no pair.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_stat_valid <= 1'b0;
      pow_stat <= {PC_ST_W{1'b0}};
      pow_prep_done <= {PC_NPAIR{1'b0}};
    end else begin
      pow_stat_valid <= pow_beta_done || pow_abort_take;
      pow_prep_done  <= {PC_NPAIR{1'b0}};
      if (pow_beta_done) begin
        pow_stat <= {pow_beta_be, pow_beta_bm, 1'b0, pow_end_tag_q, pow_beta_ant};
        pow_prep_done[pow_end_pair_q] <= 1'b1;
      end else if (pow_abort_take) begin
        pow_stat <= {
          {(PC_ST_W - PC_ST_ERASED_BIT - 1) {1'b0}},
          1'b1,
          pow_c_tok_q[PC_TOK_TAG_LSB+:PC_TAG_W],
          {PC_ANT_IDX_W{1'b0}}
        };
        if (!pow_c_first) begin
          pow_prep_done[pow_c_tok_q[PC_TOK_PAIR_BIT]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_beta_ready <= {PC_NPAIR{1'b0}};
      pow_bm0 <= {PC_BM_W{1'b0}};
      pow_be0 <= {PC_BE_W{1'b0}};
      pow_bm1 <= {PC_BM_W{1'b0}};
      pow_be1 <= {PC_BE_W{1'b0}};
    end else begin
      if (pow_beta_done && !pow_end_pair_q) begin
        pow_beta_ready[0] <= 1'b1;
        pow_bm0 <= pow_beta_bm;
        pow_be0 <= pow_beta_be;
      end else if (ld_alloc[0]) begin
        pow_beta_ready[0] <= 1'b0;
      end
      if (pow_beta_done && pow_end_pair_q) begin
        pow_beta_ready[1] <= 1'b1;
        pow_bm1 <= pow_beta_bm;
        pow_be1 <= pow_beta_be;
      end else if (ld_alloc[1]) begin
        pow_beta_ready[1] <= 1'b0;
      end
    end
  end

endmodule
