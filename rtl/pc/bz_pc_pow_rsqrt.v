// beta of the limiting antenna from Xp = P[c] acc[c] and its exponent: the
// even-exponent mantissa mx, a table seed for 2^25 / sqrt(mx) refined by
// one Newton step, then bb = P[c] y1 normalized to a 16-bit mantissa and
// clamped. One operand in flight at a time is enough, but the stages
// are those of a full pipeline.
module bz_pc_pow_rsqrt (
    clk,
    rst_n,
    rsq_in_valid,
    rsq_in_xp,
    rsq_in_ex,
    rsq_in_lim,
    rsq_out_valid,
    rsq_out_bm,
    rsq_out_be
);

  `include "bz_pc_defs.vh"

  localparam integer XP_W = PC_ACC_W + PC_LIMIT_W;
  localparam integer BL_W = 7;
  localparam integer EX_W = 10;
  localparam integer MX_W = 18;
  localparam integer Y_W = 17;
  localparam integer IDX_W = 7;
  localparam integer T0_W = 17;
  localparam integer SQ_W = 2 * (Y_W + 1);
  localparam integer MT_W = (MX_W + 1) + (T0_W + 1);
  localparam integer C0_W = 19;
  localparam integer Y1P_W = (Y_W + 1) + C0_W;
  localparam integer Y1_W = 18;
  localparam integer BB_W = (PC_LIMIT_W + 1) + (Y1_W + 1);
  localparam integer BBL_W = 6;
  localparam integer LAT = 16;
  localparam integer EV_FIRST = 2;
  localparam [MT_W-1:0] THREE_2P33 = 37'h6_0000_0000;
  localparam [IDX_W-1:0] IDX_BASE = 7'd32;
  localparam signed [EX_W-1:0] BE_BIAS = 10'sd25;
  localparam signed [EX_W-1:0] BE_HI = 10'sd127;
  localparam signed [EX_W-1:0] BE_LO = -10'sd128;

  input wire clk;
  input wire rst_n;
  input wire rsq_in_valid;
  input wire [XP_W-1:0] rsq_in_xp;
  input wire [EX_W-1:0] rsq_in_ex;
  input wire [PC_LIMIT_W-1:0] rsq_in_lim;
  output wire rsq_out_valid;
  output reg [PC_BM_W-1:0] rsq_out_bm;
  output reg [PC_BE_W-1:0] rsq_out_be;

  reg [LAT-1:0] rsq_valid_q;
  reg [PC_LIMIT_W-1:0] rsq_lim_q[0:11];
  reg signed [EX_W-1:0] rsq_ev_q[EV_FIRST:LAT-2];

  // s1: bit length of Xp
  reg [XP_W-1:0] rsq_xp_s1;
  reg signed [EX_W-1:0] rsq_ex_s1;
  reg [BL_W-1:0] rsq_bl_s1;
  reg [BL_W-1:0] rsq_bl;

  // s2: even exponent
  reg [XP_W-1:0] rsq_xp_s2;
  reg signed [EX_W-1:0] rsq_p_s2;
  wire signed [EX_W-1:0] rsq_p0;
  // verilator lint_off UNUSEDSIGNAL
  // only the parity of ex + p0 is needed
  wire signed [EX_W-1:0] rsq_sum0;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [EX_W-1:0] rsq_p;
  wire signed [EX_W-1:0] rsq_sum;

  // s3, s4: mantissa and seed
  reg [MX_W-1:0] rsq_mx_s3;
  // verilator lint_off UNUSEDSIGNAL
  // p is at least -17 where the left shift is taken, and only the low
  // bits of each shifted value are the mantissa
  wire [EX_W-1:0] rsq_p_neg;
  wire [XP_W-1:0] rsq_xp_right;
  // verilator lint_on UNUSEDSIGNAL
  wire [IDX_W-1:0] rsq_idx;
  wire [Y_W-1:0] rsq_seed;
  reg [Y_W-1:0] rsq_y0_q[4:9];
  reg [MX_W-1:0] rsq_mx_q[4:6];

  // Newton step
  // verilator lint_off UNUSEDSIGNAL
  // low bits go in the floor divisions, and y0^2 and y0 c0 stay below the
  // top bits of their products
  wire signed [SQ_W-1:0] rsq_y0sq;
  wire signed [MT_W-1:0] rsq_mt;
  wire [MT_W-1:0] rsq_resid;
  reg signed [C0_W-1:0] rsq_c0_s9;
  wire signed [Y1P_W-1:0] rsq_y1p;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [BB_W-1:0] rsq_bb;

  // s14 to s16: normalize and clamp
  reg [BB_W-1:0] rsq_bb_s14;
  reg [BBL_W-1:0] rsq_bbl_s14;
  reg [BBL_W-1:0] rsq_bbl;
  reg [PC_BM_W-1:0] rsq_bm_s15;
  // verilator lint_off UNUSEDSIGNAL
  // bb >> r has 16 significant bits
  wire [BB_W-1:0] rsq_bb_right;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [EX_W-1:0] rsq_be_s15;
  wire signed [EX_W-1:0] rsq_r;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsq_valid_q <= {LAT{1'b0}};
    end else begin
      rsq_valid_q <= {rsq_valid_q[LAT-2:0], rsq_in_valid};
    end
  end

  assign rsq_out_valid = rsq_valid_q[LAT-1];

  // Limit of the limiting antenna, needed again for bb
  always @(posedge clk) begin
    rsq_lim_q[0] <= rsq_in_lim;
    for (i = 1; i < 12; i = i + 1) begin
      rsq_lim_q[i] <= rsq_lim_q[i-1];
    end
  end

  // Bit length
  always @(*) begin
    rsq_bl = {BL_W{1'b0}};
    for (i = 0; i < XP_W; i = i + 1) begin
      if (rsq_in_xp[i]) begin
        rsq_bl = i[BL_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    rsq_xp_s1 <= rsq_in_xp;
    rsq_ex_s1 <= rsq_in_ex;
    rsq_bl_s1 <= rsq_bl;
  end

  // p = bitlen - 18, plus one when ex + p is odd
  assign rsq_p0 = $signed({{(EX_W - BL_W) {1'b0}}, rsq_bl_s1}) - 10'sd18;
  assign rsq_sum0 = rsq_ex_s1 + rsq_p0;
  assign rsq_p = rsq_p0 + {{(EX_W - 1) {1'b0}}, rsq_sum0[0]};
  assign rsq_sum = rsq_ex_s1 + rsq_p;

  always @(posedge clk) begin
    rsq_xp_s2 <= rsq_xp_s1;
    rsq_p_s2 <= rsq_p;
    rsq_ev_q[EV_FIRST] <= rsq_sum >>> 1;
  end

  always @(posedge clk) begin
    for (i = EV_FIRST + 1; i < LAT - 1; i = i + 1) begin
      rsq_ev_q[i] <= rsq_ev_q[i-1];
    end
  end

  // mx = fl(Xp, p)
  assign rsq_p_neg = -rsq_p_s2;

  assign rsq_xp_right = rsq_xp_s2 >> rsq_p_s2[5:0];

  always @(posedge clk) begin
    if (rsq_p_s2[EX_W-1]) begin
      rsq_mx_s3 <= rsq_xp_s2[MX_W-1:0] << rsq_p_neg[4:0];
    end else begin
      rsq_mx_s3 <= rsq_xp_right[MX_W-1:0];
    end
  end

  // Seed
  assign rsq_idx = rsq_mx_s3[MX_W-1:MX_W-IDX_W] - IDX_BASE;

  bz_pc_rsqrt_table u_table (
      .rsq_tab_idx(rsq_idx),
      .rsq_tab_val(rsq_seed)
  );

  always @(posedge clk) begin
    rsq_y0_q[4] <= rsq_seed;
    rsq_mx_q[4] <= rsq_mx_s3;
    for (i = 5; i <= 9; i = i + 1) begin
      rsq_y0_q[i] <= rsq_y0_q[i-1];
    end
    for (i = 5; i <= 6; i = i + 1) begin
      rsq_mx_q[i] <= rsq_mx_q[i-1];
    end
  end

  // t0 = fl(y0^2, 17), in s6
  bz_mul #(
      .A_W(Y_W + 1),
      .B_W(Y_W + 1)
  ) u_y0sq (
      .clk  (clk),
      .mul_a({1'b0, rsq_y0_q[4]}),
      .mul_b({1'b0, rsq_y0_q[4]}),
      .mul_p(rsq_y0sq)
  );

  // mx t0, in s8
  bz_mul #(
      .A_W(MX_W + 1),
      .B_W(T0_W + 1)
  ) u_mt (
      .clk  (clk),
      .mul_a({1'b0, rsq_mx_q[6]}),
      .mul_b({1'b0, rsq_y0sq[SQ_W-3:SQ_W-2-T0_W]}),
      .mul_p(rsq_mt)
  );

  // c0 = fl(3 2^33 - mx t0, 18), in s9
  assign rsq_resid = THREE_2P33 - rsq_mt;

  always @(posedge clk) begin
    rsq_c0_s9 <= rsq_resid[MT_W-1:MT_W-C0_W];
  end

  // y1 = fl(y0 c0, 16), in s11
  bz_mul #(
      .A_W(Y_W + 1),
      .B_W(C0_W)
  ) u_y1 (
      .clk  (clk),
      .mul_a({1'b0, rsq_y0_q[9]}),
      .mul_b(rsq_c0_s9),
      .mul_p(rsq_y1p)
  );

  // bb = P[c] y1, in s13
  bz_mul #(
      .A_W(PC_LIMIT_W + 1),
      .B_W(Y1_W + 1)
  ) u_bb (
      .clk  (clk),
      .mul_a({1'b0, rsq_lim_q[10]}),
      .mul_b({1'b0, rsq_y1p[Y1_W+15:16]}),
      .mul_p(rsq_bb)
  );

  // Bit length of bb
  always @(*) begin
    rsq_bbl = {BBL_W{1'b0}};
    for (i = 0; i < BB_W; i = i + 1) begin
      if (rsq_bb[i]) begin
        rsq_bbl = i[BBL_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    rsq_bb_s14  <= rsq_bb;
    rsq_bbl_s14 <= rsq_bbl;
  end

  // bm = fl(bb, r), be = r - 25 - ev
  assign rsq_r = $signed({{(EX_W - BBL_W) {1'b0}}, rsq_bbl_s14}) - 10'sd16;

  assign rsq_bb_right = rsq_bb_s14 >> rsq_r[4:0];

  always @(posedge clk) begin
    rsq_bm_s15 <= rsq_bb_right[PC_BM_W-1:0];
    rsq_be_s15 <= rsq_r - BE_BIAS - rsq_ev_q[LAT-2];
  end

  // Clamps
  always @(posedge clk) begin
    if (rsq_be_s15 > BE_HI) begin
      rsq_out_bm <= PC_BM_MAX;
      rsq_out_be <= PC_BE_MAX;
    end else if (rsq_be_s15 < BE_LO) begin
      rsq_out_bm <= {PC_BM_W{1'b0}};
      rsq_out_be <= PC_BE_MIN;
    end else begin
      rsq_out_bm <= rsq_bm_s15;
      rsq_out_be <= rsq_be_s15[PC_BE_W-1:0];
    end
  end

endmodule
