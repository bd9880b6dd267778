// Power of one antenna row of W: w = conj(h) Am for the eight users with 64
// complex products, rounded by the subcarrier's shift sw to 18 bits, then
// the sum of the 16 squares. One antenna a cycle, fixed latency, no stall.
// The sideband rides along with the antenna so the caller needs no latency
// constant of its own.
module bz_pc_pow_pass (
    clk,
    rst_n,
    pass_in_valid,
    pass_in_side,
    pass_in_h,
    pass_in_am,
    pass_in_sw,
    pass_out_valid,
    pass_out_side,
    pass_out_pw,
    pass_busy
);
  parameter integer SIDE_W = 2;
  // The upper CTRL_W bits of the side word are control and take the reset
  parameter integer CTRL_W = 1;

  `include "bz_pc_defs.vh"

  localparam integer H_W = PC_CHN_W;
  localparam integer PROD_W = PC_CHN_W + PC_AM_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer W_W = TERM_W + 3;
  localparam integer RND_W = W_W + 1;
  localparam integer SQ_W = 2 * PC_AM_W;
  localparam integer PW_W = 39;
  localparam integer SW_W = 5;
  localparam integer AM_VEC_W = PC_AWORD_W - PC_EA_W;
  localparam integer LAT = 14;
  localparam integer SW_DELAY = 7;
  localparam signed [RND_W-1:0] W18_MAX = 35'sh1FFFF;
  localparam signed [RND_W-1:0] W18_MIN = -35'sh20000;

  input wire clk;
  input wire rst_n;
  input wire pass_in_valid;
  input wire [SIDE_W-1:0] pass_in_side;
  input wire [PC_HWORD_W-1:0] pass_in_h;
  input wire [AM_VEC_W-1:0] pass_in_am;
  input wire [SW_W-1:0] pass_in_sw;
  output wire pass_out_valid;
  output wire [SIDE_W-1:0] pass_out_side;
  output wire [PW_W-1:0] pass_out_pw;
  output wire pass_busy;

  reg [LAT-1:0] pass_valid_q;
  reg [CTRL_W-1:0] pass_ctrl_q[0:LAT-1];
  reg [SIDE_W-CTRL_W-1:0] pass_data_q[0:LAT-1];
  reg [SW_W-1:0] pass_sw_q[0:SW_DELAY-1];

  integer i;

  // Valid and sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q <= {LAT{1'b0}};
    end else begin
      pass_valid_q <= {pass_valid_q[LAT-2:0], pass_in_valid};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LAT; i = i + 1) begin
        pass_ctrl_q[i] <= {CTRL_W{1'b0}};
      end
    end else begin
      pass_ctrl_q[0] <= pass_in_side[SIDE_W-1-:CTRL_W];
      for (i = 1; i < LAT; i = i + 1) begin
        pass_ctrl_q[i] <= pass_ctrl_q[i-1];
      end
    end
  end

  always @(posedge clk) begin
    pass_data_q[0] <= pass_in_side[SIDE_W-CTRL_W-1:0];
    for (i = 1; i < LAT; i = i + 1) begin
      pass_data_q[i] <= pass_data_q[i-1];
    end
  end

  always @(posedge clk) begin
    pass_sw_q[0] <= pass_in_sw;
    for (i = 1; i < SW_DELAY; i = i + 1) begin
      pass_sw_q[i] <= pass_sw_q[i-1];
    end
  end

  assign pass_out_valid = pass_valid_q[LAT-1];
  assign pass_out_side = {pass_ctrl_q[LAT-1], pass_data_q[LAT-1]};
  assign pass_busy = (pass_valid_q != {LAT{1'b0}});

  genvar u;
  genvar v;
  genvar n;

  // Per user column u: the eight terms conj(h[v]) Am[v][u], their sum, the
  // rounding to w18 and the two squares
  wire [2*SQ_W-1:0] pass_sq[0:PC_NUSR-1];

  generate
    for (u = 0; u < PC_NUSR; u = u + 1) begin : g_col
      wire signed [TERM_W-1:0] term_re[0:PC_NUSR-1];
      wire signed [TERM_W-1:0] term_im[0:PC_NUSR-1];

      for (v = 0; v < PC_NUSR; v = v + 1) begin : g_term
        wire [2*H_W-1:0] h_v = pass_in_h[PC_HCPLX_W*v+:PC_HCPLX_W];
        reg signed [TERM_W-1:0] re_s3;
        reg signed [TERM_W-1:0] im_s3;

        if (v == u) begin : g_diag
          // Am[u][u] is real: conj(h) d = (hr d, -hi d)
          wire signed [PROD_W-1:0] diag_rr;
          wire signed [PROD_W-1:0] diag_ir;

          bz_mul #(
              .A_W(H_W),
              .B_W(PC_AM_W)
          ) u_rr (
              .clk  (clk),
              .mul_a(h_v[H_W-1:0]),
              .mul_b(pass_in_am[PC_AM_W*u+:PC_AM_W]),
              .mul_p(diag_rr)
          );

          bz_mul #(
              .A_W(H_W),
              .B_W(PC_AM_W)
          ) u_ir (
              .clk  (clk),
              .mul_a(h_v[2*H_W-1:H_W]),
              .mul_b(pass_in_am[PC_AM_W*u+:PC_AM_W]),
              .mul_p(diag_ir)
          );

          always @(posedge clk) begin
            re_s3 <= {diag_rr[PROD_W-1], diag_rr};
            im_s3 <= -{diag_ir[PROD_W-1], diag_ir};
          end
        end else begin : g_off
          // Stored entry o of the pair (min, max); below the diagonal the
          // conjugate is used
          localparam integer LO = (v < u) ? v : u;
          localparam integer HI = (v < u) ? u : v;
          localparam integer OFF = 7 * LO - (LO * (LO - 1)) / 2 + HI - LO - 1;

          wire signed [PROD_W-1:0] off_rr;
          wire signed [PROD_W-1:0] off_ii;
          wire signed [PROD_W-1:0] off_ri;
          wire signed [PROD_W-1:0] off_ir;

          bz_cmul #(
              .A_W(H_W),
              .B_W(PC_AM_W)
          ) u_cmul (
              .clk    (clk),
              .cmul_a (h_v),
              .cmul_b (pass_in_am[PC_A_OFF_LSB+2*PC_AM_W*OFF+:2*PC_AM_W]),
              .cmul_rr(off_rr),
              .cmul_ii(off_ii),
              .cmul_ri(off_ri),
              .cmul_ir(off_ir)
          );

          if (v < u) begin : g_upper
            always @(posedge clk) begin
              re_s3 <= off_rr + off_ii;
              im_s3 <= off_ri - off_ir;
            end
          end else begin : g_lower
            always @(posedge clk) begin
              re_s3 <= off_rr - off_ii;
              im_s3 <= -(off_ri + off_ir);
            end
          end
        end

        assign term_re[v] = re_s3;
        assign term_im[v] = im_s3;
      end

      // Sum over v, one adder level a stage
      reg signed [TERM_W:0] re_s4[0:3];
      reg signed [TERM_W:0] im_s4[0:3];
      reg signed [TERM_W+1:0] re_s5[0:1];
      reg signed [TERM_W+1:0] im_s5[0:1];
      reg signed [W_W-1:0] re_s6;
      reg signed [W_W-1:0] im_s6;

      always @(posedge clk) begin
        for (i = 0; i < 4; i = i + 1) begin
          re_s4[i] <= term_re[2*i] + term_re[2*i+1];
          im_s4[i] <= term_im[2*i] + term_im[2*i+1];
        end
        for (i = 0; i < 2; i = i + 1) begin
          re_s5[i] <= re_s4[2*i] + re_s4[2*i+1];
          im_s5[i] <= im_s4[2*i] + im_s4[2*i+1];
        end
        re_s6 <= re_s5[0] + re_s5[1];
        im_s6 <= im_s5[0] + im_s5[1];
      end

      // w18 = sat(rnd(w, sw), 18)
      wire [SW_W-1:0] sw_s6 = pass_sw_q[SW_DELAY-2];
      wire [SW_W-1:0] sw_s7 = pass_sw_q[SW_DELAY-1];
      wire [RND_W-1:0] half = (sw_s6 == {SW_W{1'b0}}) ?
          {RND_W{1'b0}} : ({{(RND_W - 1) {1'b0}}, 1'b1} << (sw_s6 - 1'b1));
      reg signed [RND_W-1:0] re_s7;
      reg signed [RND_W-1:0] im_s7;
      wire signed [RND_W-1:0] re_sh = re_s7 >>> sw_s7;
      wire signed [RND_W-1:0] im_sh = im_s7 >>> sw_s7;
      reg signed [PC_AM_W-1:0] re_s8;
      reg signed [PC_AM_W-1:0] im_s8;

      always @(posedge clk) begin
        re_s7 <= {re_s6[W_W-1], re_s6} + $signed(half);
        im_s7 <= {im_s6[W_W-1], im_s6} + $signed(half);
      end

      always @(posedge clk) begin
        if (re_sh > W18_MAX) begin
          re_s8 <= W18_MAX[PC_AM_W-1:0];
        end else if (re_sh < W18_MIN) begin
          re_s8 <= W18_MIN[PC_AM_W-1:0];
        end else begin
          re_s8 <= re_sh[PC_AM_W-1:0];
        end
        if (im_sh > W18_MAX) begin
          im_s8 <= W18_MAX[PC_AM_W-1:0];
        end else if (im_sh < W18_MIN) begin
          im_s8 <= W18_MIN[PC_AM_W-1:0];
        end else begin
          im_s8 <= im_sh[PC_AM_W-1:0];
        end
      end

      // Squares
      wire signed [SQ_W-1:0] sq_re;
      wire signed [SQ_W-1:0] sq_im;

      bz_mul #(
          .A_W(PC_AM_W),
          .B_W(PC_AM_W)
      ) u_sq_re (
          .clk  (clk),
          .mul_a(re_s8),
          .mul_b(re_s8),
          .mul_p(sq_re)
      );

      bz_mul #(
          .A_W(PC_AM_W),
          .B_W(PC_AM_W)
      ) u_sq_im (
          .clk  (clk),
          .mul_a(im_s8),
          .mul_b(im_s8),
          .mul_p(sq_im)
      );

      assign pass_sq[u] = {sq_im, sq_re};
    end
  endgenerate

  // pw = sum of the 16 squares, each below 2^35
  reg [  SQ_W:0] pw_s11 [0:7];
  reg [SQ_W+1:0] pw_s12 [0:3];
  reg [SQ_W+2:0] pw_s13 [0:1];
  reg [PW_W-1:0] pw_s14;

  generate
    for (n = 0; n < 8; n = n + 1) begin : g_pw
      always @(posedge clk) begin
        pw_s11[n] <= {1'b0, pass_sq[n][SQ_W-1:0]} + {1'b0, pass_sq[n][2*SQ_W-1:SQ_W]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      pw_s12[i] <= {1'b0, pw_s11[2*i]} + {1'b0, pw_s11[2*i+1]};
    end
    for (i = 0; i < 2; i = i + 1) begin
      pw_s13[i] <= {1'b0, pw_s12[2*i]} + {1'b0, pw_s12[2*i+1]};
    end
    pw_s14 <= pw_s13[0] + pw_s13[1];
  end

  assign pass_out_pw = pw_s14;

endmodule
