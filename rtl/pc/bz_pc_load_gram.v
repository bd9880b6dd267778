// Gram engine of the loader, one antenna vector of eight users a cycle.
// Every entry h[u] conj(h[v]) of the 36 kept is formed from products of its
// own, each in a stage of its own, summed in pairs and accumulated over the
// 64 antennas of a subcarrier. The exact sums leave for one cycle after the
// antenna that carries the emit flag.
module bz_pc_load_gram (
    clk,
    rst_n,
    gram_in_valid,
    gram_in_vec,
    gram_in_first,
    gram_in_emit,
    gram_busy,
    gram_out_valid,
    gram_out_diag,
    gram_out_off
);

  `include "bz_pc_defs.vh"

  localparam integer GRAM_PROD_W = 2 * PC_CHN_W;
  localparam integer GRAM_PSUM_W = GRAM_PROD_W + 1;
  localparam integer GRAM_ACC_W = 31;
  localparam integer GRAM_DIAG_BUS_W = PC_NUSR * GRAM_ACC_W;
  localparam integer GRAM_OFF_BUS_W = 2 * PC_NOFF * GRAM_ACC_W;

  input wire clk;
  input wire rst_n;
  input wire gram_in_valid;
  input wire [PC_HWORD_W-1:0] gram_in_vec;
  input wire gram_in_first;
  input wire gram_in_emit;
  output wire gram_busy;
  output wire gram_out_valid;
  output wire [GRAM_DIAG_BUS_W-1:0] gram_out_diag;
  output wire [GRAM_OFF_BUS_W-1:0] gram_out_off;

  genvar gu;
  genvar gv;

  // Control along the product pipeline: operands (o), products (p), pair
  // sums (s) and accumulators (a)
  reg gram_valid_o;
  reg gram_valid_p;
  reg gram_valid_s;
  reg gram_valid_a;
  reg gram_first_o;
  reg gram_first_p;
  reg gram_first_s;
  reg gram_emit_o;
  reg gram_emit_p;
  reg gram_emit_s;
  reg gram_emit_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_valid_o <= 1'b0;
      gram_valid_p <= 1'b0;
      gram_valid_s <= 1'b0;
      gram_valid_a <= 1'b0;
      gram_emit_o  <= 1'b0;
      gram_emit_p  <= 1'b0;
      gram_emit_s  <= 1'b0;
      gram_emit_a  <= 1'b0;
      gram_first_o <= 1'b0;
      gram_first_p <= 1'b0;
      gram_first_s <= 1'b0;
    end else begin
      gram_valid_o <= gram_in_valid;
      gram_valid_p <= gram_valid_o;
      gram_valid_s <= gram_valid_p;
      gram_valid_a <= gram_valid_s;
      gram_emit_o  <= gram_in_valid && gram_in_emit;
      gram_emit_p  <= gram_emit_o;
      gram_emit_s  <= gram_emit_p;
      gram_emit_a  <= gram_emit_s;
      gram_first_o <= gram_in_first;
      gram_first_p <= gram_first_o;
      gram_first_s <= gram_first_p;
    end
  end

  // Diagonal entries |h[u]|^2
  generate
    for (gu = 0; gu < PC_NUSR; gu = gu + 1) begin : g_diag
      wire signed [PC_CHN_W-1:0] re = gram_in_vec[gu*PC_HCPLX_W+:PC_CHN_W];
      wire signed [PC_CHN_W-1:0] im = gram_in_vec[gu*PC_HCPLX_W+PC_CHN_W+:PC_CHN_W];
      wire signed [GRAM_PROD_W-1:0] prod_rr_p;
      wire signed [GRAM_PROD_W-1:0] prod_ii_p;
      reg signed [GRAM_PSUM_W-1:0] sum_s;
      reg signed [GRAM_ACC_W-1:0] acc_a;
      wire signed [GRAM_ACC_W-1:0] sum_ext = {
        {(GRAM_ACC_W - GRAM_PSUM_W) {sum_s[GRAM_PSUM_W-1]}}, sum_s
      };

      bz_mul #(
          .A_W(PC_CHN_W),
          .B_W(PC_CHN_W)
      ) u_rr (
          .clk  (clk),
          .mul_a(re),
          .mul_b(re),
          .mul_p(prod_rr_p)
      );

      bz_mul #(
          .A_W(PC_CHN_W),
          .B_W(PC_CHN_W)
      ) u_ii (
          .clk  (clk),
          .mul_a(im),
          .mul_b(im),
          .mul_p(prod_ii_p)
      );

      always @(posedge clk) begin
        if (gram_valid_p) begin
          sum_s <= {prod_rr_p[GRAM_PROD_W-1], prod_rr_p} + {prod_ii_p[GRAM_PROD_W-1], prod_ii_p};
        end
        if (gram_valid_s) begin
          acc_a <= gram_first_s ? sum_ext : acc_a + sum_ext;
        end
      end

      assign gram_out_diag[gu*GRAM_ACC_W+:GRAM_ACC_W] = acc_a;
    end

    // Off-diagonal entries h[u] conj(h[v]) for u < v, in row order
    for (gu = 0; gu < PC_NUSR - 1; gu = gu + 1) begin : g_row
      for (gv = gu + 1; gv < PC_NUSR; gv = gv + 1) begin : g_col
        localparam integer OFF = gu * 7 - (gu * (gu - 1)) / 2 + (gv - gu - 1);
        wire signed [GRAM_PROD_W-1:0] prod_rr_p;
        wire signed [GRAM_PROD_W-1:0] prod_ii_p;
        wire signed [GRAM_PROD_W-1:0] prod_ri_p;
        wire signed [GRAM_PROD_W-1:0] prod_ir_p;
        reg signed [GRAM_PSUM_W-1:0] sum_re_s;
        reg signed [GRAM_PSUM_W-1:0] sum_im_s;
        reg signed [GRAM_ACC_W-1:0] acc_re_a;
        reg signed [GRAM_ACC_W-1:0] acc_im_a;
        wire signed [GRAM_ACC_W-1:0] sum_re_ext = {
          {(GRAM_ACC_W - GRAM_PSUM_W) {sum_re_s[GRAM_PSUM_W-1]}}, sum_re_s
        };
        wire signed [GRAM_ACC_W-1:0] sum_im_ext = {
          {(GRAM_ACC_W - GRAM_PSUM_W) {sum_im_s[GRAM_PSUM_W-1]}}, sum_im_s
        };

        bz_cmul #(
            .A_W(PC_CHN_W),
            .B_W(PC_CHN_W)
        ) u_cmul (
            .clk    (clk),
            .cmul_a (gram_in_vec[gu*PC_HCPLX_W+:PC_HCPLX_W]),
            .cmul_b (gram_in_vec[gv*PC_HCPLX_W+:PC_HCPLX_W]),
            .cmul_rr(prod_rr_p),
            .cmul_ii(prod_ii_p),
            .cmul_ri(prod_ri_p),
            .cmul_ir(prod_ir_p)
        );

        // h[u] conj(h[v]): Re = rr + ii, Im = ir - ri
        always @(posedge clk) begin
          if (gram_valid_p) begin
            sum_re_s <= {prod_rr_p[GRAM_PROD_W-1], prod_rr_p} +
                {prod_ii_p[GRAM_PROD_W-1], prod_ii_p};
            sum_im_s <= {prod_ir_p[GRAM_PROD_W-1], prod_ir_p} -
                {prod_ri_p[GRAM_PROD_W-1], prod_ri_p};
          end
          if (gram_valid_s) begin
            acc_re_a <= gram_first_s ? sum_re_ext : acc_re_a + sum_re_ext;
            acc_im_a <= gram_first_s ? sum_im_ext : acc_im_a + sum_im_ext;
          end
        end

        assign gram_out_off[OFF*2*GRAM_ACC_W+:GRAM_ACC_W] = acc_re_a;
        assign gram_out_off[OFF*2*GRAM_ACC_W+GRAM_ACC_W+:GRAM_ACC_W] = acc_im_a;
      end
    end
  endgenerate

  assign gram_out_valid = gram_valid_a && gram_emit_a;
  assign gram_busy = gram_valid_o || gram_valid_p || gram_valid_s || gram_valid_a;

endmodule
