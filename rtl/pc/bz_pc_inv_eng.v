// Inverse engine. It takes one equilibrated matrix B at a time and works
// through the micro-op table of bz_pc_inv_ucode: every cycle one complex
// product of two register-file slots goes into the accumulator, and the last
// term of each sum is rounded, saturated and written back to a slot. Pivots
// leave through the reciprocal, and the diagonals of the inverse set the
// block exponent f before the remaining outputs are rounded. The A word is
// read straight from the slots once eng_done has pulsed.
module bz_pc_inv_eng (
    clk,
    rst_n,
    eng_start,
    eng_bd,
    eng_bo,
    eng_q,
    eng_mask,
    eng_floor,
    eng_s,
    eng_done,
    eng_aword,
    eng_clamp
);

  `include "bz_pc_defs.vh"

  localparam integer ENG_Q_W = 3;
  localparam integer ENG_FLOOR_W = 7;
  localparam integer ENG_CLAMP_W = 4;
  localparam integer ENG_IDX_W = 3;
  localparam integer ENG_SLOT_W = 2 * PC_AM_W;
  localparam integer ENG_ADDR_W = 7;
  localparam integer ENG_NSLOT = 100;
  localparam integer ENG_PC_W = 9;
  localparam integer ENG_OP_W = 37;
  localparam integer ENG_PROD_W = 2 * PC_AM_W;
  localparam integer ENG_COMB_W = ENG_PROD_W + 1;
  localparam integer ENG_ACC_W = 40;
  localparam integer ENG_SH_W = 6;
  localparam integer ENG_SHX_W = 9;
  localparam integer ENG_V_W = ENG_ACC_W + 15;
  localparam integer ENG_CLIP_W = 21;
  localparam integer ENG_Y_W = 54;
  localparam integer ENG_F_W = 6;
  localparam integer ENG_YE_W = 8;
  localparam integer ENG_YM_W = 17;

  // Slot regions
  localparam integer ENG_SLOT_BD = 0;
  localparam integer ENG_SLOT_BO = 8;
  localparam integer ENG_SLOT_LS = 36;
  localparam integer ENG_SLOT_YM = 92;
  localparam [ENG_ADDR_W-1:0] ENG_SLOT_YM_ADDR = 7'd92;
  localparam integer ENG_SLOT_MS = 64;
  localparam integer ENG_NVIEW = 64;
  localparam [ENG_SLOT_W-1:0] ENG_ONE_WORD = 36'd4096;

  // Post steps of a sum's last term
  localparam [2:0] POST_NONE = 3'd0;
  localparam [2:0] POST_R12 = 3'd1;
  localparam [2:0] POST_PIVOT = 3'd2;
  localparam [2:0] POST_L = 3'd3;
  localparam [2:0] POST_B = 3'd4;
  localparam [2:0] POST_XD = 3'd5;
  localparam [2:0] POST_AD = 3'd6;
  localparam [2:0] POST_XO = 3'd7;

  // Shift codes u = sh + 14 of the rounding unit
  localparam signed [ENG_SHX_W-1:0] SHX_R12 = 9'sd26;
  localparam signed [ENG_SHX_W-1:0] SHX_L = 9'sd2;
  localparam signed [ENG_SHX_W-1:0] SHX_B = 9'sd31;
  localparam signed [ENG_SHX_W-1:0] SHX_X = 9'sd14;

  localparam signed [PC_AM_W-1:0] ENG_AM_MAX = 18'sh1FFFF;
  localparam signed [PC_AM_W-1:0] ENG_AM_MIN = -18'sh20000;
  localparam signed [ENG_CLIP_W-1:0] ENG_CLIP_MAX = 21'sh0FFFFF;
  localparam signed [ENG_CLIP_W-1:0] ENG_CLIP_MIN = -21'sh100000;

  input wire clk;
  input wire rst_n;

  // Equilibrated matrix, loaded in the start cycle
  input wire eng_start;
  input wire [PC_NUSR*PC_CD_W-1:0] eng_bd;
  input wire [PC_NOFF*2*PC_CO_W-1:0] eng_bo;
  input wire [PC_NUSR*ENG_Q_W-1:0] eng_q;
  input wire [PC_MASK_W-1:0] eng_mask;
  input wire [ENG_FLOOR_W-1:0] eng_floor;
  input wire [PC_C_EXP_W-1:0] eng_s;

  // Result, held until the next start
  output wire eng_done;
  output wire [PC_AWORD_W-1:0] eng_aword;
  output wire [ENG_CLAMP_W-1:0] eng_clamp;

  // Sequencer
  reg eng_run_q;
  reg [ENG_PC_W-1:0] eng_pc_q;
  reg eng_done_q;
  wire [ENG_PC_W-1:0] uc_len;
  wire [ENG_OP_W-1:0] uc_op;
  reg [ENG_OP_W-1:0] iss_op_q;

  // Per-subcarrier state
  reg [ENG_SLOT_W-1:0] slot_q[0:ENG_NSLOT-1];
  reg [PC_NUSR*ENG_Q_W-1:0] eng_q_q;
  reg [PC_MASK_W-1:0] eng_mask_q;
  reg [ENG_FLOOR_W-1:0] eng_floor_q;
  reg [PC_C_EXP_W-1:0] eng_s_q;
  reg [ENG_CLAMP_W-1:0] eng_clamp_q;
  reg signed [ENG_YE_W-1:0] ye_q[0:PC_NUSR-1];
  reg signed [ENG_YE_W-1:0] exp_e_q;
  reg [ENG_F_W-1:0] exp_f_q;
  reg signed [ENG_ACC_W-1:0] xd_q[0:PC_NUSR-1];

  // Issue fields
  wire iss_valid = iss_op_q[36];
  wire [ENG_ADDR_W-1:0] iss_a = iss_op_q[35:29];
  wire [ENG_ADDR_W-1:0] iss_b = iss_op_q[28:22];
  wire iss_conj_a = iss_op_q[21];
  wire iss_conj_b = iss_op_q[20];
  wire iss_neg = iss_op_q[19];
  wire iss_first = iss_op_q[18];
  wire [2:0] iss_post = iss_op_q[17:15];
  wire [ENG_ADDR_W-1:0] iss_dest = iss_op_q[14:8];
  wire [ENG_IDX_W-1:0] iss_idx1 = iss_op_q[7:5];
  wire [ENG_IDX_W-1:0] iss_idx2 = iss_op_q[4:2];
  wire iss_grp_first = iss_op_q[1];
  wire iss_grp_last = iss_op_q[0];

  wire [ENG_SLOT_W-1:0] port_a_view[0:ENG_NVIEW-1];
  wire [ENG_SLOT_W-1:0] port_b_view[0:ENG_NVIEW-1];
  reg [ENG_SLOT_W-1:0] iss_opa;
  reg [ENG_SLOT_W-1:0] iss_opb;
  // verilator lint_off UNUSEDSIGNAL  // u lies in 0 to 50
  reg signed [ENG_SHX_W-1:0] iss_shx;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ENG_SHX_W-1:0] iss_ye = {{(ENG_SHX_W - ENG_YE_W) {ye_q[iss_idx1][ENG_YE_W-1]}}, ye_q[iss_idx1]};
  wire signed [ENG_SHX_W-1:0] iss_e = {{(ENG_SHX_W - ENG_YE_W) {exp_e_q[ENG_YE_W-1]}}, exp_e_q};
  wire signed [ENG_SHX_W-1:0] iss_f = {{(ENG_SHX_W - ENG_F_W) {1'b0}}, exp_f_q};
  wire signed [ENG_SHX_W-1:0] iss_q1 = {{(ENG_SHX_W - ENG_Q_W) {1'b0}}, eng_q_q[ENG_Q_W*iss_idx1+:ENG_Q_W]};
  wire signed [ENG_SHX_W-1:0] iss_q2 = {{(ENG_SHX_W - ENG_Q_W) {1'b0}}, eng_q_q[ENG_Q_W*iss_idx2+:ENG_Q_W]};

  // Operand stage
  reg s1_valid;
  reg s1_conj_a;
  reg s1_conj_b;
  reg s1_neg;
  reg s1_first;
  reg [2:0] s1_post;
  reg [ENG_ADDR_W-1:0] s1_dest;
  reg [ENG_IDX_W-1:0] s1_idx1;
  reg s1_grp_first;
  reg s1_grp_last;
  reg [ENG_SH_W-1:0] s1_sh;

  // Product stage
  wire signed [ENG_PROD_W-1:0] mul_rr;
  wire signed [ENG_PROD_W-1:0] mul_ii;
  wire signed [ENG_PROD_W-1:0] mul_ri;
  wire signed [ENG_PROD_W-1:0] mul_ir;
  reg s2_valid;
  reg s2_conj_a;
  reg s2_conj_b;
  reg s2_neg;
  reg s2_first;
  reg [2:0] s2_post;
  reg [ENG_ADDR_W-1:0] s2_dest;
  reg [ENG_IDX_W-1:0] s2_idx1;
  reg s2_grp_first;
  reg s2_grp_last;
  reg [ENG_SH_W-1:0] s2_sh;

  // Combine stage
  reg signed [ENG_COMB_W-1:0] comb_re;
  reg signed [ENG_COMB_W-1:0] comb_im;
  reg signed [ENG_ACC_W-1:0] s3_re;
  reg signed [ENG_ACC_W-1:0] s3_im;
  reg s3_cin;
  reg s3_valid;
  // One copy for each part of the accumulator, against the select's fan-out
  (* keep *) reg s3_first_re;
  (* keep *) reg s3_first_im;
  reg [2:0] s3_post;
  reg [ENG_ADDR_W-1:0] s3_dest;
  reg [ENG_IDX_W-1:0] s3_idx1;
  reg s3_grp_first;
  reg s3_grp_last;
  reg [ENG_SH_W-1:0] s3_sh;

  // Accumulate stage
  reg signed [ENG_ACC_W-1:0] acc_re_q;
  reg signed [ENG_ACC_W-1:0] acc_im_q;
  reg s4_last;
  reg [2:0] s4_post;
  reg [ENG_ADDR_W-1:0] s4_dest;
  reg [ENG_IDX_W-1:0] s4_idx1;
  reg s4_grp_first;
  reg s4_grp_last;
  reg [ENG_SH_W-1:0] s4_sh;

  // Rounding unit: coarse shift, fine shift with clip, round and saturate
  wire signed [ENG_V_W-1:0] rnd_v_re = {acc_re_q, 15'd0};
  wire signed [ENG_V_W-1:0] rnd_v_im = {acc_im_q, 15'd0};
  reg signed [ENG_V_W-1:0] s5_re;
  reg signed [ENG_V_W-1:0] s5_im;
  reg s5_last;
  reg [2:0] s5_post;
  reg [ENG_ADDR_W-1:0] s5_dest;
  reg [ENG_IDX_W-1:0] s5_idx1;
  reg [2:0] s5_fine;
  wire signed [ENG_V_W-1:0] rnd_fine_re = s5_re >>> s5_fine;
  wire signed [ENG_V_W-1:0] rnd_fine_im = s5_im >>> s5_fine;
  reg signed [ENG_CLIP_W-1:0] s6_re;
  reg signed [ENG_CLIP_W-1:0] s6_im;
  reg s6_last;
  reg [2:0] s6_post;
  reg [ENG_ADDR_W-1:0] s6_dest;
  reg [ENG_IDX_W-1:0] s6_idx1;
  wire signed [ENG_CLIP_W:0] rnd_inc_re = {s6_re[ENG_CLIP_W-1], s6_re} + 22'sd1;
  wire signed [ENG_CLIP_W:0] rnd_inc_im = {s6_im[ENG_CLIP_W-1], s6_im} + 22'sd1;
  // verilator lint_off UNUSEDSIGNAL  // the low bit is the rounding bit
  wire signed [ENG_CLIP_W:0] rnd_half_re = rnd_inc_re >>> 1;
  wire signed [ENG_CLIP_W:0] rnd_half_im = rnd_inc_im >>> 1;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [PC_AM_W-1:0] rnd_out_re;
  wire signed [PC_AM_W-1:0] rnd_out_im;
  wire wr_en;

  // Exponent of the inverse
  reg [ENG_Y_W-1:0] s5_y;
  reg s5_y_valid;
  reg s5_y_act;
  reg s5_y_first;
  reg s5_y_last;
  reg [ENG_Y_W-1:0] ymax_q;
  reg s6_y_last;

  // Pivots
  reg piv_valid_s7;
  reg signed [PC_AM_W-1:0] piv_dt_s7;
  reg [ENG_IDX_W-1:0] piv_idx_s7;
  reg piv_valid_s8;
  reg [ENG_YM_W-1:0] piv_d_s8;
  reg piv_valid_s9;
  reg [ENG_YM_W-1:0] piv_m_s9;
  reg [ENG_YE_W-1:0] piv_e_s9;
  reg [ENG_IDX_W-1:0] piv_idx_q;
  wire rcp_out_valid;
  wire [ENG_YM_W-1:0] rcp_out_m;
  wire [ENG_YE_W-1:0] rcp_out_e;
  wire signed [ENG_YE_W-1:0] rcp_ye = rcp_out_e;
  wire [4:0] piv_len;
  wire [ENG_ADDR_W-1:0] rcp_slot = ENG_SLOT_YM_ADDR + {{(ENG_ADDR_W - ENG_IDX_W) {1'b0}}, piv_idx_q};

  function automatic [4:0] bitlen17;
    input [ENG_YM_W-1:0] x;
    integer n;
    begin
      bitlen17 = 5'd0;
      for (n = 0; n < ENG_YM_W; n = n + 1) begin
        if (x[n]) begin
          bitlen17 = n[4:0] + 5'd1;
        end
      end
    end
  endfunction

  function automatic [5:0] bitlen54;
    input [ENG_Y_W-1:0] x;
    integer n;
    begin
      bitlen54 = 6'd0;
      for (n = 0; n < ENG_Y_W; n = n + 1) begin
        if (x[n]) begin
          bitlen54 = n[5:0] + 6'd1;
        end
      end
    end
  endfunction

  // Sequencer
  bz_pc_inv_ucode u_ucode (
      .uc_pc (eng_pc_q),
      .uc_len(uc_len),
      .uc_op (uc_op)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_run_q  <= 1'b0;
      eng_pc_q   <= {ENG_PC_W{1'b0}};
      eng_done_q <= 1'b0;
      iss_op_q   <= {ENG_OP_W{1'b0}};
    end else begin
      eng_done_q <= 1'b0;
      if (eng_start) begin
        eng_run_q <= 1'b1;
        eng_pc_q  <= {ENG_PC_W{1'b0}};
      end else if (eng_run_q) begin
        eng_pc_q <= eng_pc_q + 1'b1;
        if (eng_pc_q == uc_len) begin
          eng_run_q  <= 1'b0;
          eng_done_q <= 1'b1;
        end
      end
      iss_op_q <= eng_run_q ? uc_op : {ENG_OP_W{1'b0}};
    end
  end

  // Subcarrier parameters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_mask_q <= {PC_MASK_W{1'b0}};
    end else if (eng_start) begin
      eng_mask_q <= eng_mask;
    end
  end

  always @(posedge clk) begin
    if (eng_start) begin
      eng_q_q <= eng_q;
      eng_floor_q <= eng_floor;
      eng_s_q <= eng_s;
    end
  end

  // Operand read. Port A sees slots 0 to 35 and Mi, port B sees l, the
  // reciprocal mantissas and Mi, and code 64 on either is the constant 4096.
  genvar view;
  generate
    for (view = 0; view < ENG_NVIEW; view = view + 1) begin : g_view
      if (view < ENG_SLOT_LS) begin : g_a_low
        assign port_a_view[view] = slot_q[view];
      end else begin : g_a_mi
        assign port_a_view[view] = slot_q[view+ENG_SLOT_MS-ENG_SLOT_LS];
      end
      if (view < ENG_SLOT_MS - ENG_SLOT_LS) begin : g_b_l
        assign port_b_view[view] = slot_q[view+ENG_SLOT_LS];
      end else if (view < ENG_SLOT_LS) begin : g_b_ym
        assign port_b_view[view] = slot_q[view+ENG_SLOT_YM-(ENG_SLOT_MS-ENG_SLOT_LS)];
      end else begin : g_b_mi
        assign port_b_view[view] = slot_q[view+ENG_SLOT_MS-ENG_SLOT_LS];
      end
    end
  endgenerate

  always @(*) begin
    iss_opa = ENG_ONE_WORD;
    iss_opb = ENG_ONE_WORD;
    if (!iss_a[ENG_ADDR_W-1]) begin
      iss_opa = port_a_view[iss_a[ENG_ADDR_W-2:0]];
    end
    if (!iss_b[ENG_ADDR_W-1]) begin
      iss_opb = port_b_view[iss_b[ENG_ADDR_W-2:0]];
    end
  end

  // Rounding shift of the sum, as u = sh + 14
  always @(*) begin
    case (iss_post)
      POST_L:   iss_shx = SHX_L - iss_ye;
      POST_B:   iss_shx = SHX_B + iss_e - iss_ye;
      POST_AD:  iss_shx = SHX_X + iss_f - iss_q1 - iss_q1;
      POST_XO:  iss_shx = SHX_X + iss_f - iss_q1 - iss_q2;
      POST_R12: iss_shx = SHX_R12;
      default:  iss_shx = SHX_R12;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_last  <= 1'b0;
      s5_last  <= 1'b0;
      s6_last  <= 1'b0;
    end else begin
      s1_valid <= iss_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_last  <= s3_valid && (s3_post != POST_NONE);
      s5_last  <= s4_last;
      s6_last  <= s5_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_conj_a <= 1'b0;
      s1_conj_b <= 1'b0;
      s1_neg <= 1'b0;
      s1_first <= 1'b0;
      s1_post <= 3'd0;
      s1_dest <= {ENG_ADDR_W{1'b0}};
      s1_idx1 <= {ENG_IDX_W{1'b0}};
      s1_grp_first <= 1'b0;
      s1_grp_last <= 1'b0;
      s1_sh <= {ENG_SH_W{1'b0}};
    end else begin
      s1_conj_a <= iss_conj_a;
      s1_conj_b <= iss_conj_b;
      s1_neg <= iss_neg;
      s1_first <= iss_first;
      s1_post <= iss_post;
      s1_dest <= iss_dest;
      s1_idx1 <= iss_idx1;
      s1_grp_first <= iss_grp_first;
      s1_grp_last <= iss_grp_last;
      s1_sh <= iss_shx[ENG_SH_W-1:0];
    end
  end

  // Products
  bz_cmul #(
      .A_W(PC_AM_W),
      .B_W(PC_AM_W)
  ) u_cmul (
      .clk    (clk),
      .cmul_a (iss_opa),
      .cmul_b (iss_opb),
      .cmul_rr(mul_rr),
      .cmul_ii(mul_ii),
      .cmul_ri(mul_ri),
      .cmul_ir(mul_ir)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_conj_a <= 1'b0;
      s2_conj_b <= 1'b0;
      s2_neg <= 1'b0;
      s2_first <= 1'b0;
      s2_post <= 3'd0;
      s2_dest <= {ENG_ADDR_W{1'b0}};
      s2_idx1 <= {ENG_IDX_W{1'b0}};
      s2_grp_first <= 1'b0;
      s2_grp_last <= 1'b0;
      s2_sh <= {ENG_SH_W{1'b0}};
    end else begin
      s2_conj_a <= s1_conj_a;
      s2_conj_b <= s1_conj_b;
      s2_neg <= s1_neg;
      s2_first <= s1_first;
      s2_post <= s1_post;
      s2_dest <= s1_dest;
      s2_idx1 <= s1_idx1;
      s2_grp_first <= s1_grp_first;
      s2_grp_last <= s1_grp_last;
      s2_sh <= s1_sh;
    end
  end

  // Combine. No table entry conjugates both operands. A negated term leaves
  // here inverted, and the accumulator adds the carry, which keeps the
  // negation off the accumulator loop. A diagonal of the inverse re-enters
  // here from xd_q as a one-term sum.
  always @(*) begin
    if (s2_conj_a ^ s2_conj_b) begin
      comb_re = mul_rr + mul_ii;
    end else begin
      comb_re = mul_rr - mul_ii;
    end
    if (s2_conj_b) begin
      comb_im = mul_ir - mul_ri;
    end else if (s2_conj_a) begin
      comb_im = mul_ri - mul_ir;
    end else begin
      comb_im = mul_ri + mul_ir;
    end
  end

  always @(posedge clk) begin
    if (s2_post == POST_AD) begin
      s3_re  <= xd_q[s2_idx1];
      s3_im  <= {ENG_ACC_W{1'b0}};
      s3_cin <= 1'b0;
    end else if (s2_neg) begin
      s3_re  <= ~{{(ENG_ACC_W - ENG_COMB_W) {comb_re[ENG_COMB_W-1]}}, comb_re};
      s3_im  <= ~{{(ENG_ACC_W - ENG_COMB_W) {comb_im[ENG_COMB_W-1]}}, comb_im};
      s3_cin <= 1'b1;
    end else begin
      s3_re  <= {{(ENG_ACC_W - ENG_COMB_W) {comb_re[ENG_COMB_W-1]}}, comb_re};
      s3_im  <= {{(ENG_ACC_W - ENG_COMB_W) {comb_im[ENG_COMB_W-1]}}, comb_im};
      s3_cin <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_first_re <= 1'b0;
      s3_first_im <= 1'b0;
      s3_post <= 3'd0;
      s3_dest <= {ENG_ADDR_W{1'b0}};
      s3_idx1 <= {ENG_IDX_W{1'b0}};
      s3_grp_first <= 1'b0;
      s3_grp_last <= 1'b0;
      s3_sh <= {ENG_SH_W{1'b0}};
    end else begin
      s3_first_re <= s2_first;
      s3_first_im <= s2_first;
      s3_post <= s2_post;
      s3_dest <= s2_dest;
      s3_idx1 <= s2_idx1;
      s3_grp_first <= s2_grp_first;
      s3_grp_last <= s2_grp_last;
      s3_sh <= s2_sh;
    end
  end

  // Accumulate. Every sum starts with its first term, so idle cycles may
  // leave anything here. The first-term select comes after the adder, which
  // keeps its fan-out off the accumulator loop.
  always @(posedge clk) begin
    if (s3_first_re) begin
      acc_re_q <= s3_re + {{(ENG_ACC_W - 1) {1'b0}}, s3_cin};
    end else begin
      acc_re_q <= acc_re_q + s3_re + {{(ENG_ACC_W - 1) {1'b0}}, s3_cin};
    end
    if (s3_first_im) begin
      acc_im_q <= s3_im + {{(ENG_ACC_W - 1) {1'b0}}, s3_cin};
    end else begin
      acc_im_q <= acc_im_q + s3_im + {{(ENG_ACC_W - 1) {1'b0}}, s3_cin};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_post <= 3'd0;
      s4_dest <= {ENG_ADDR_W{1'b0}};
      s4_idx1 <= {ENG_IDX_W{1'b0}};
      s4_grp_first <= 1'b0;
      s4_grp_last <= 1'b0;
      s4_sh <= {ENG_SH_W{1'b0}};
    end else begin
      s4_post <= s3_post;
      s4_dest <= s3_dest;
      s4_idx1 <= s3_idx1;
      s4_grp_first <= s3_grp_first;
      s4_grp_last <= s3_grp_last;
      s4_sh <= s3_sh;
    end
  end

  // Coarse shift
  always @(posedge clk) begin
    s5_re <= rnd_v_re >>> {s4_sh[ENG_SH_W-1:3], 3'd0};
    s5_im <= rnd_v_im >>> {s4_sh[ENG_SH_W-1:3], 3'd0};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_fine <= 3'd0;
      s5_post <= 3'd0;
      s5_dest <= {ENG_ADDR_W{1'b0}};
      s5_idx1 <= {ENG_IDX_W{1'b0}};
    end else begin
      s5_fine <= s4_sh[2:0];
      s5_post <= s4_post;
      s5_dest <= s4_dest;
      s5_idx1 <= s4_idx1;
    end
  end

  // Fine shift, clipped to 21 bits, which keeps every saturation
  always @(posedge clk) begin
    if (rnd_fine_re[ENG_V_W-1:ENG_CLIP_W-1] == {(ENG_V_W - ENG_CLIP_W + 1) {rnd_fine_re[ENG_V_W-1]}}) begin
      s6_re <= rnd_fine_re[ENG_CLIP_W-1:0];
    end else begin
      s6_re <= rnd_fine_re[ENG_V_W-1] ? ENG_CLIP_MIN : ENG_CLIP_MAX;
    end
    if (rnd_fine_im[ENG_V_W-1:ENG_CLIP_W-1] == {(ENG_V_W - ENG_CLIP_W + 1) {rnd_fine_im[ENG_V_W-1]}}) begin
      s6_im <= rnd_fine_im[ENG_CLIP_W-1:0];
    end else begin
      s6_im <= rnd_fine_im[ENG_V_W-1] ? ENG_CLIP_MIN : ENG_CLIP_MAX;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_post <= 3'd0;
      s6_dest <= {ENG_ADDR_W{1'b0}};
      s6_idx1 <= {ENG_IDX_W{1'b0}};
    end else begin
      s6_post <= s5_post;
      s6_dest <= s5_dest;
      s6_idx1 <= s5_idx1;
    end
  end

  // Round half up and saturate
  assign rnd_out_re = (rnd_half_re > $signed(
      {{(ENG_CLIP_W - PC_AM_W + 1) {1'b0}}, ENG_AM_MAX}
  )) ? ENG_AM_MAX : (rnd_half_re < $signed(
      {{(ENG_CLIP_W - PC_AM_W + 1) {1'b1}}, ENG_AM_MIN}
  )) ? ENG_AM_MIN : rnd_half_re[PC_AM_W-1:0];
  assign rnd_out_im = (rnd_half_im > $signed(
      {{(ENG_CLIP_W - PC_AM_W + 1) {1'b0}}, ENG_AM_MAX}
  )) ? ENG_AM_MAX : (rnd_half_im < $signed(
      {{(ENG_CLIP_W - PC_AM_W + 1) {1'b1}}, ENG_AM_MIN}
  )) ? ENG_AM_MIN : rnd_half_im[PC_AM_W-1:0];

  assign wr_en = s6_last && (s6_post != POST_PIVOT) && (s6_post != POST_XD);

  // Register file
  integer slot;
  always @(posedge clk) begin
    if (eng_start) begin
      for (slot = 0; slot < PC_NUSR; slot = slot + 1) begin
        slot_q[ENG_SLOT_BD+slot] <= {{(ENG_SLOT_W - PC_CD_W) {1'b0}}, eng_bd[PC_CD_W*slot+:PC_CD_W]};
      end
      for (slot = 0; slot < PC_NOFF; slot = slot + 1) begin
        slot_q[ENG_SLOT_BO+slot] <= eng_bo[2*PC_CO_W*slot+:2*PC_CO_W];
      end
    end
    if (wr_en) begin
      slot_q[s6_dest] <= {rnd_out_im, rnd_out_re};
    end
    if (rcp_out_valid) begin
      slot_q[rcp_slot] <= {{(ENG_SLOT_W - ENG_YM_W) {1'b0}}, rcp_out_m};
    end
  end

  // Diagonals of the inverse and their exponent f
  always @(posedge clk) begin
    if (s4_last && (s4_post == POST_XD)) begin
      xd_q[s4_idx1] <= acc_re_q;
    end
    s5_y <= {{(ENG_Y_W - ENG_ACC_W) {1'b0}}, acc_re_q} << {eng_q_q[ENG_Q_W*s4_idx1+:ENG_Q_W], 1'b0};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_y_act <= 1'b0;
      s5_y_first <= 1'b0;
      s5_y_last <= 1'b0;
    end else begin
      s5_y_act <= eng_mask_q[s4_idx1];
      s5_y_first <= s4_grp_first;
      s5_y_last <= s4_grp_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_y_valid <= 1'b0;
      s6_y_last  <= 1'b0;
    end else begin
      s5_y_valid <= s4_last && (s4_post == POST_XD);
      s6_y_last  <= s5_y_valid && s5_y_last;
    end
  end

  always @(posedge clk) begin
    if (s5_y_valid) begin
      if (s5_y_act && (s5_y_first || (s5_y > ymax_q))) begin
        ymax_q <= s5_y;
      end else if (s5_y_first) begin
        ymax_q <= {ENG_Y_W{1'b0}};
      end
    end
    if (s6_y_last) begin
      if (bitlen54(ymax_q) > 6'd17) begin
        exp_f_q <= bitlen54(ymax_q) - 6'd17;
      end else begin
        exp_f_q <= {ENG_F_W{1'b0}};
      end
    end
  end

  // Pivot floor and clamp count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_valid_s7 <= 1'b0;
      piv_valid_s8 <= 1'b0;
      piv_valid_s9 <= 1'b0;
    end else begin
      piv_valid_s7 <= s6_last && (s6_post == POST_PIVOT);
      piv_valid_s8 <= piv_valid_s7;
      piv_valid_s9 <= piv_valid_s8;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_idx_s7 <= {ENG_IDX_W{1'b0}};
      piv_idx_q  <= {ENG_IDX_W{1'b0}};
    end else begin
      piv_idx_s7 <= s6_idx1;
      if (piv_valid_s7) begin
        piv_idx_q <= piv_idx_s7;
      end
    end
  end

  always @(posedge clk) begin
    piv_dt_s7 <= rnd_out_re;
    if (piv_dt_s7 < $signed({11'd0, eng_floor_q})) begin
      piv_d_s8 <= {{(ENG_YM_W - ENG_FLOOR_W) {1'b0}}, eng_floor_q};
    end else begin
      piv_d_s8 <= piv_dt_s7[ENG_YM_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (eng_start) begin
      eng_clamp_q <= {ENG_CLAMP_W{1'b0}};
    end else if (piv_valid_s7 && eng_mask_q[piv_idx_s7] && (piv_dt_s7 < $signed({11'd0, eng_floor_q}))) begin
      eng_clamp_q <= eng_clamp_q + 1'b1;
    end
  end

  // norm(d, 0): d lies in [1, 2^17 - 1], so the shift is left or none
  assign piv_len = bitlen17(piv_d_s8);

  always @(posedge clk) begin
    piv_m_s9 <= piv_d_s8 << (5'd17 - piv_len);
    piv_e_s9 <= {3'd0, piv_len} - 8'd17;
  end

  bz_recip u_recip (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcp_in_valid (piv_valid_s9),
      .rcp_in_m     (piv_m_s9),
      .rcp_in_e     (piv_e_s9),
      .rcp_out_valid(rcp_out_valid),
      .rcp_out_m    (rcp_out_m),
      .rcp_out_e    (rcp_out_e)
  );

  // Reciprocal exponents and their maximum E. Pivots come in user order.
  always @(posedge clk) begin
    if (rcp_out_valid) begin
      ye_q[piv_idx_q] <= rcp_ye;
      if ((piv_idx_q == {ENG_IDX_W{1'b0}}) || (rcp_ye > exp_e_q)) begin
        exp_e_q <= rcp_ye;
      end
    end
  end

  // A word
  genvar u;
  genvar v;
  generate
    for (u = 0; u < PC_NUSR; u = u + 1) begin : g_diag
      assign eng_aword[PC_AM_W*u+:PC_AM_W] = eng_mask_q[u] ? slot_q[ENG_SLOT_YM+u][PC_AM_W-1:0] : {PC_AM_W{1'b0}};
    end
    for (u = 0; u < PC_NUSR; u = u + 1) begin : g_row
      for (v = u + 1; v < PC_NUSR; v = v + 1) begin : g_col
        localparam integer O = 7 * u - u * (u - 1) / 2 + v - u - 1;
        assign eng_aword[PC_A_OFF_LSB+2*PC_AM_W*O+:2*PC_AM_W] = (eng_mask_q[u] && eng_mask_q[v]) ?
            slot_q[ENG_SLOT_LS+O] : {(2 * PC_AM_W) {1'b0}};
      end
    end
  endgenerate

  // ea = s + 5 - E - f
  // verilator lint_off UNUSEDSIGNAL  // ea lies in -15 to 49
  wire signed [ENG_SHX_W-1:0] eng_ea = $signed({5'd0, eng_s_q}) + 9'sd5 - iss_e - iss_f;
  // verilator lint_on UNUSEDSIGNAL
  assign eng_aword[PC_A_EA_LSB+:PC_EA_W] = eng_ea[PC_EA_W-1:0];

  assign eng_done = eng_done_q;
  assign eng_clamp = eng_clamp_q;

endmodule
