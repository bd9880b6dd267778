// Pipelined F18 reciprocal: a table seed refined by one Newton step, then
// renormalized. One operand per cycle, BZ_RECIP_LAT cycles from in to out,
// and the outputs hold between results.
// The table lookup works on the input port, so rcp_in_m must come from a flop.
// COPIES registers of the mantissa drive rcp_out_m side by side, one for
// each group of readers, so that no bit of it drives many multipliers.
module bz_recip (
    clk,
    rst_n,
    rcp_in_valid,
    rcp_in_m,
    rcp_in_e,
    rcp_out_valid,
    rcp_out_m,
    rcp_out_e
);
  parameter integer COPIES = 1;

  `include "bz_defs.vh"
  `include "bz_recip.vh"

  localparam integer PROD_W = 2 * BZ_FM_W;
  localparam integer CORR_W = BZ_FM_W + 1;
  localparam [BZ_FE_W:0] EXP_BIAS = 9'd33;

  input wire clk;
  input wire rst_n;
  input wire rcp_in_valid;
  input wire [BZ_FM_W-1:0] rcp_in_m;
  input wire [BZ_FE_W-1:0] rcp_in_e;
  output wire rcp_out_valid;
  output wire [COPIES*BZ_FM_W-1:0] rcp_out_m;
  output wire [BZ_FE_W-1:0] rcp_out_e;

  reg [BZ_RECIP_LAT-1:0] rcp_valid_q;

  wire [BZ_FM_W-1:0] rcp_seed;
  reg [BZ_FM_W-1:0] rcp_m_s1;
  reg [BZ_FM_W-1:0] rcp_y0_s1;
  reg [BZ_FE_W-1:0] rcp_e_s1;

  reg [PROD_W-1:0] rcp_t_s2;
  reg [BZ_FM_W-1:0] rcp_y0_s2;
  reg [BZ_FE_W-1:0] rcp_e_s2;

  // verilator lint_off UNUSEDSIGNAL  // low bits go in the floor division
  wire [PROD_W:0] rcp_resid;
  // verilator lint_on UNUSEDSIGNAL
  reg [CORR_W-1:0] rcp_c_s3;
  reg [BZ_FM_W-1:0] rcp_y0_s3;
  reg [BZ_FE_W-1:0] rcp_ne_s3;

  // verilator lint_off UNUSEDSIGNAL  // low bits go in the floor division
  reg [PROD_W-1:0] rcp_y1_s4;
  // verilator lint_on UNUSEDSIGNAL
  reg [BZ_FE_W-1:0] rcp_ne_s4;
  reg [BZ_FE_W-1:0] rcp_ne1_s4;
  reg [BZ_FE_W-1:0] rcp_nem1_s4;

  wire [CORR_W-1:0] rcp_y1;
  reg [BZ_FM_W-1:0] rcp_m_next;
  reg [BZ_FE_W-1:0] rcp_e_next;
  reg [BZ_FE_W-1:0] rcp_e_s5;

  bz_recip_table u_table (
      .rcp_tab_idx(rcp_in_m[BZ_FM_W-2:BZ_FM_W-1-BZ_RECIP_IDX_W]),
      .rcp_tab_val(rcp_seed)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcp_valid_q <= {BZ_RECIP_LAT{1'b0}};
    end else begin
      rcp_valid_q <= {rcp_valid_q[BZ_RECIP_LAT-2:0], rcp_in_valid};
    end
  end

  // seed
  always @(posedge clk) begin
    rcp_m_s1  <= rcp_in_m;
    rcp_y0_s1 <= rcp_seed;
    rcp_e_s1  <= rcp_in_e;
  end

  // t = m * y0
  always @(posedge clk) begin
    rcp_t_s2  <= rcp_m_s1 * rcp_y0_s1;
    rcp_y0_s2 <= rcp_y0_s1;
    rcp_e_s2  <= rcp_e_s1;
  end

  // c = (2^34 - t) >> 17
  assign rcp_resid = {1'b1, {PROD_W{1'b0}}} - {1'b0, rcp_t_s2};

  always @(posedge clk) begin
    rcp_c_s3  <= rcp_resid[PROD_W:BZ_FM_W];
    rcp_y0_s3 <= rcp_y0_s2;
    rcp_ne_s3 <= ~rcp_e_s2 - (EXP_BIAS[BZ_FE_W-1:0] - 8'd1);
  end

  // y0 * c
  always @(posedge clk) begin
    rcp_y1_s4   <= rcp_y0_s3 * rcp_c_s3;
    rcp_ne_s4   <= rcp_ne_s3;
    rcp_ne1_s4  <= rcp_ne_s3 + 8'd1;
    rcp_nem1_s4 <= rcp_ne_s3 - 8'd1;
  end

  // y1 = (y0 * c) >> 16 lies in [2^16 - 1, 2^17]. Both ends need a one-bit
  // renormalization, the low end only for a.m = 2^17 - 1.
  assign rcp_y1 = rcp_y1_s4[PROD_W-1:BZ_FM_W-1];

  always @(*) begin
    if (rcp_y1[CORR_W-1]) begin
      rcp_m_next = rcp_y1[CORR_W-1:1];
      rcp_e_next = rcp_ne1_s4;
    end else if (rcp_y1[BZ_FM_W-1]) begin
      rcp_m_next = rcp_y1[BZ_FM_W-1:0];
      rcp_e_next = rcp_ne_s4;
    end else begin
      rcp_m_next = {rcp_y1[BZ_FM_W-2:0], 1'b0};
      rcp_e_next = rcp_nem1_s4;
    end
  end

  // The result holds until the next one
  always @(posedge clk) begin
    if (rcp_valid_q[BZ_RECIP_LAT-2]) begin
      rcp_e_s5 <= rcp_e_next;
    end
  end

  genvar copy;

  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg [BZ_FM_W-1:0] rcp_m_s5;

      always @(posedge clk) begin
        if (rcp_valid_q[BZ_RECIP_LAT-2]) begin
          rcp_m_s5 <= rcp_m_next;
        end
      end

      assign rcp_out_m[copy*BZ_FM_W+:BZ_FM_W] = rcp_m_s5;
    end
  endgenerate

  assign rcp_out_valid = rcp_valid_q[BZ_RECIP_LAT-1];
  assign rcp_out_e = rcp_e_s5;

endmodule
