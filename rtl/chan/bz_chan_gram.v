// Gram engine computing G = H^H H of one subcarrier from the loader's beats.
// Eight beats of one antenna group (users 0 to 7) fill the transpose register,
// which is then copied into a shift register that hands one antenna vector
// per cycle to the rank-1 update, and every product takes its operands from a
// register copy of its own. After the 64th antenna of a subcarrier the exact
// sums leave for one cycle on gram_out_*.
module bz_chan_gram (
    clk,
    rst_n,
    gram_in_valid,
    gram_in_data,
    gram_in_user,
    gram_in_group,
    gram_in_k,
    gram_busy,
    gram_out_valid,
    gram_out_k,
    gram_out_gd,
    gram_out_go
);

  `include "bz_defs.vh"
  `include "bz_chan.vh"

  input wire clk;
  input wire rst_n;
  input wire gram_in_valid;
  input wire [BZ_H_WORD_W-1:0] gram_in_data;
  input wire [2:0] gram_in_user;
  input wire [2:0] gram_in_group;
  input wire [CHAN_K_W-1:0] gram_in_k;
  output wire gram_busy;
  output wire gram_out_valid;
  output wire [CHAN_K_W-1:0] gram_out_k;
  output wire [CHAN_GD_BUS_W-1:0] gram_out_gd;
  output wire [CHAN_GO_BUS_W-1:0] gram_out_go;

  localparam integer ELEM_W = 2 * BZ_CHN_W;
  localparam [2:0] LAST_IDX = 3'd7;

  integer idx;
  genvar gu;
  genvar gv;

  // Transpose register, users 0 to 6 of the group being filled
  reg [BZ_H_WORD_W-1:0] gram_fill_q[0:BZ_NUSR-2];

  always @(posedge clk) begin
    if (gram_in_valid && (gram_in_user != LAST_IDX)) begin
      gram_fill_q[gram_in_user] <= gram_in_data;
    end
  end

  // Update register, shifted by one antenna per cycle
  wire gram_group_done = gram_in_valid && (gram_in_user == LAST_IDX);
  reg gram_upd_active_q;
  reg [2:0] gram_upd_ant_q;
  reg [2:0] gram_upd_group_q;
  reg [CHAN_K_W-1:0] gram_upd_k_q;
  reg [BZ_H_WORD_W-1:0] gram_upd_q[0:BZ_NUSR-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_upd_active_q <= 1'b0;
      gram_upd_ant_q <= 3'd0;
    end else if (gram_group_done) begin
      gram_upd_active_q <= 1'b1;
      gram_upd_ant_q <= 3'd0;
    end else if (gram_upd_active_q) begin
      gram_upd_active_q <= (gram_upd_ant_q != LAST_IDX);
      gram_upd_ant_q <= gram_upd_ant_q + 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_upd_group_q <= 3'd0;
      gram_upd_k_q <= {CHAN_K_W{1'b0}};
    end else if (gram_group_done) begin
      gram_upd_group_q <= gram_in_group;
      gram_upd_k_q <= gram_in_k;
    end
  end

  always @(posedge clk) begin
    if (gram_group_done) begin
      for (idx = 0; idx < BZ_NUSR - 1; idx = idx + 1) begin
        gram_upd_q[idx] <= gram_fill_q[idx];
      end
      gram_upd_q[BZ_NUSR-1] <= gram_in_data;
    end else if (gram_upd_active_q) begin
      for (idx = 0; idx < BZ_NUSR; idx = idx + 1) begin
        gram_upd_q[idx] <= {{ELEM_W{1'b0}}, gram_upd_q[idx][BZ_H_WORD_W-1:ELEM_W]};
      end
    end
  end

  // Antenna vector of this cycle
  wire signed [BZ_CHN_W-1:0] gram_re[0:BZ_NUSR-1];
  wire signed [BZ_CHN_W-1:0] gram_im[0:BZ_NUSR-1];

  generate
    for (gu = 0; gu < BZ_NUSR; gu = gu + 1) begin : g_vec
      assign gram_re[gu] = gram_upd_q[gu][BZ_CHN_W-1:0];
      assign gram_im[gu] = gram_upd_q[gu][ELEM_W-1:BZ_CHN_W];
    end
  endgenerate

  // Operand copies. Each user's word feeds 30 multipliers, so every product
  // takes its operands from registers of its own and every entry has its own
  // accumulate flag. The keep attributes stop synthesis from merging the equal
  // copies back into one wide fan-out.
  reg gram_valid_o;
  reg gram_first_o;
  reg gram_last_o;
  reg [CHAN_K_W-1:0] gram_k_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_valid_o <= 1'b0;
      gram_first_o <= 1'b0;
      gram_last_o  <= 1'b0;
      gram_k_o     <= {CHAN_K_W{1'b0}};
    end else begin
      gram_valid_o <= gram_upd_active_q;
      if (gram_upd_active_q) begin
        gram_first_o <= (gram_upd_group_q == 3'd0) && (gram_upd_ant_q == 3'd0);
        gram_last_o  <= (gram_upd_group_q == LAST_IDX) && (gram_upd_ant_q == LAST_IDX);
        gram_k_o     <= gram_upd_k_q;
      end
    end
  end

  // Products, each in its own stage
  reg gram_valid_p;
  reg gram_first_p;
  reg gram_last_p;
  reg [CHAN_K_W-1:0] gram_k_p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_valid_p <= 1'b0;
      gram_first_p <= 1'b0;
      gram_last_p  <= 1'b0;
      gram_k_p     <= {CHAN_K_W{1'b0}};
    end else begin
      gram_valid_p <= gram_valid_o;
      if (gram_valid_o) begin
        gram_first_p <= gram_first_o;
        gram_last_p  <= gram_last_o;
        gram_k_p     <= gram_k_o;
      end
    end
  end

  // Pair sums and accumulation control
  reg gram_valid_s;
  reg gram_last_s;
  reg [CHAN_K_W-1:0] gram_k_s;
  reg gram_valid_a;
  reg gram_last_a;
  reg [CHAN_K_W-1:0] gram_k_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_valid_s <= 1'b0;
      gram_valid_a <= 1'b0;
      gram_last_a  <= 1'b0;
      gram_last_s  <= 1'b0;
      gram_k_s     <= {CHAN_K_W{1'b0}};
      gram_k_a     <= {CHAN_K_W{1'b0}};
    end else begin
      gram_valid_s <= gram_valid_p;
      gram_valid_a <= gram_valid_s;
      gram_last_a  <= gram_valid_s && gram_last_s;
      if (gram_valid_p) begin
        gram_last_s <= gram_last_p;
        gram_k_s    <= gram_k_p;
      end
      if (gram_valid_s) begin
        gram_k_a <= gram_k_s;
      end
    end
  end

  // Diagonal entries |h_u|^2
  generate
    for (gu = 0; gu < BZ_NUSR; gu = gu + 1) begin : g_diag
      (* keep *) reg signed [BZ_CHN_W-1:0] re_o;
      (* keep *) reg signed [BZ_CHN_W-1:0] im_o;
      (* keep *) reg first_s;
      reg signed [CHAN_PROD_W-1:0] prod_rr_p;
      reg signed [CHAN_PROD_W-1:0] prod_ii_p;
      reg signed [CHAN_PSUM_W-1:0] sum_s;
      reg signed [BZ_GACC_W-1:0] acc_a;
      wire signed [BZ_GACC_W-1:0] sum_ext = {
        {(BZ_GACC_W - CHAN_PSUM_W) {sum_s[CHAN_PSUM_W-1]}}, sum_s
      };

      always @(posedge clk) begin
        if (gram_upd_active_q) begin
          re_o <= gram_re[gu];
          im_o <= gram_im[gu];
        end
        if (gram_valid_o) begin
          prod_rr_p <= re_o * re_o;
          prod_ii_p <= im_o * im_o;
        end
        if (gram_valid_p) begin
          sum_s <= prod_rr_p + prod_ii_p;
        end
        if (gram_valid_s) begin
          acc_a <= first_s ? sum_ext : acc_a + sum_ext;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_s <= 1'b0;
        end else if (gram_valid_p) begin
          first_s <= gram_first_p;
        end
      end

      assign gram_out_gd[gu*BZ_GACC_W+:BZ_GACC_W] = acc_a;
    end

    // Off-diagonal entries conj(h_u) h_v for u < v, in row order
    for (gu = 0; gu < BZ_NUSR - 1; gu = gu + 1) begin : g_row
      for (gv = gu + 1; gv < BZ_NUSR; gv = gv + 1) begin : g_col
        localparam integer OFF = gu * 7 - (gu * (gu - 1)) / 2 + (gv - gu - 1);
        (* keep *) reg signed [BZ_CHN_W-1:0] rr_a_o;
        (* keep *) reg signed [BZ_CHN_W-1:0] rr_b_o;
        (* keep *) reg signed [BZ_CHN_W-1:0] ii_a_o;
        (* keep *) reg signed [BZ_CHN_W-1:0] ii_b_o;
        (* keep *) reg signed [BZ_CHN_W-1:0] ri_a_o;
        (* keep *) reg signed [BZ_CHN_W-1:0] ri_b_o;
        (* keep *) reg signed [BZ_CHN_W-1:0] ir_a_o;
        (* keep *) reg signed [BZ_CHN_W-1:0] ir_b_o;
        (* keep *) reg first_s;
        reg signed [CHAN_PROD_W-1:0] prod_rr_p;
        reg signed [CHAN_PROD_W-1:0] prod_ii_p;
        reg signed [CHAN_PROD_W-1:0] prod_ri_p;
        reg signed [CHAN_PROD_W-1:0] prod_ir_p;
        reg signed [CHAN_PSUM_W-1:0] sum_re_s;
        reg signed [CHAN_PSUM_W-1:0] sum_im_s;
        reg signed [BZ_GACC_W-1:0] acc_re_a;
        reg signed [BZ_GACC_W-1:0] acc_im_a;
        wire signed [BZ_GACC_W-1:0] sum_re_ext = {
          {(BZ_GACC_W - CHAN_PSUM_W) {sum_re_s[CHAN_PSUM_W-1]}}, sum_re_s
        };
        wire signed [BZ_GACC_W-1:0] sum_im_ext = {
          {(BZ_GACC_W - CHAN_PSUM_W) {sum_im_s[CHAN_PSUM_W-1]}}, sum_im_s
        };

        always @(posedge clk) begin
          if (gram_upd_active_q) begin
            rr_a_o <= gram_re[gu];
            rr_b_o <= gram_re[gv];
            ii_a_o <= gram_im[gu];
            ii_b_o <= gram_im[gv];
            ri_a_o <= gram_re[gu];
            ri_b_o <= gram_im[gv];
            ir_a_o <= gram_im[gu];
            ir_b_o <= gram_re[gv];
          end
          if (gram_valid_o) begin
            prod_rr_p <= rr_a_o * rr_b_o;
            prod_ii_p <= ii_a_o * ii_b_o;
            prod_ri_p <= ri_a_o * ri_b_o;
            prod_ir_p <= ir_a_o * ir_b_o;
          end
          if (gram_valid_p) begin
            sum_re_s <= prod_rr_p + prod_ii_p;
            sum_im_s <= prod_ri_p - prod_ir_p;
          end
          if (gram_valid_s) begin
            acc_re_a <= first_s ? sum_re_ext : acc_re_a + sum_re_ext;
            acc_im_a <= first_s ? sum_im_ext : acc_im_a + sum_im_ext;
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            first_s <= 1'b0;
          end else if (gram_valid_p) begin
            first_s <= gram_first_p;
          end
        end

        assign gram_out_go[OFF*2*BZ_GACC_W+:BZ_GACC_W] = acc_re_a;
        assign gram_out_go[OFF*2*BZ_GACC_W+BZ_GACC_W+:BZ_GACC_W] = acc_im_a;
      end
    end
  endgenerate

  assign gram_out_valid = gram_valid_a && gram_last_a;
  assign gram_out_k = gram_k_a;
  assign gram_busy = gram_upd_active_q || gram_valid_o || gram_valid_p || gram_valid_s || gram_valid_a;

endmodule
