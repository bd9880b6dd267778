// Antennas unit of the precoder. Each record from the symbols unit gives
// eight output beats, one a cycle: the beat reads row (k, g) of the H plane
// in use, forms conj(h) u18 for eight antennas with 64 complex products and
// rounds by the record's shift F. Beats are issued only while the output
// FIFO has room for every beat in flight, so m_ant backpressure never stalls
// the pipeline, and a release marker waits until every earlier beat has left.
module bz_pc_ant (
    clk,
    rst_n,
    sym_u_valid,
    ant_u_ready,
    sym_u,
    sym_u_f,
    sym_u_k,
    sym_u_ncode,
    sym_u_pair,
    sym_u_tag,
    sym_u_block,
    sym_u_zero,
    sym_u_erased_all,
    sym_u_erased_last,
    sym_u_release,
    ant_h_req,
    ant_h_pair,
    ant_h_addr,
    ld_h_ant_rdata,
    m_ant_tvalid,
    m_ant_tready,
    m_ant_tdata,
    m_ant_tuser,
    m_ant_tlast,
    ant_sat_count,
    ant_block_done,
    ant_use_done
);

  `include "bz_pc_defs.vh"

  localparam integer ANT_K_W = PC_LOG2NMAX;
  localparam [ANT_K_W-1:0] ANT_K_LAST_64 = 8'd63;
  localparam [ANT_K_W-1:0] ANT_K_LAST_128 = 8'd127;
  localparam [ANT_K_W-1:0] ANT_K_LAST_256 = 8'd255;
  localparam integer ANT_G_W = 3;
  localparam integer ANT_SH_W = 6;
  localparam integer ANT_PROD_W = PC_CHN_W + PC_U_W;
  localparam integer ANT_S1_W = ANT_PROD_W + 1;
  localparam integer ANT_S2_W = ANT_PROD_W + 2;
  localparam integer ANT_S3_W = ANT_PROD_W + 3;
  localparam integer ANT_XS_W = ANT_PROD_W + 4;
  localparam integer ANT_PRE_W = 17;
  localparam integer ANT_Z_W = ANT_XS_W + ANT_PRE_W;
  localparam integer ANT_T_W = PC_OUT_W + 2;
  localparam integer ANT_NPART = 2 * PC_NGRP;
  localparam integer ANT_SAT_W = 5;

  // Issue to the FIFO write. The FIFO holds every beat in flight with room
  // to spare, so a ready sink takes one beat a cycle.
  localparam integer ANT_LAT = 10;
  localparam integer ANT_OUT_DEPTH = 16;
  localparam integer ANT_OUT_ADDR_W = 4;
  localparam integer ANT_CNT_W = ANT_OUT_ADDR_W + 1;
  localparam integer ANT_OUT_CTL_W = PC_ANT_TUSER_W + 1;

  // Beat control along the pipeline: {sh, block, tag, erased, last, first,
  // zero}
  localparam integer ANT_B_ZERO_BIT = 0;
  localparam integer ANT_B_FIRST_BIT = 1;
  localparam integer ANT_B_LAST_BIT = 2;
  localparam integer ANT_B_ERASED_BIT = 3;
  localparam integer ANT_B_TAG_LSB = 4;
  localparam integer ANT_B_BLK_LSB = ANT_B_TAG_LSB + PC_TAG_W;
  localparam integer ANT_B_SH_LSB = ANT_B_BLK_LSB + PC_BLK_W;
  localparam integer ANT_B_W = ANT_B_SH_LSB + ANT_SH_W;

  localparam [ANT_G_W-1:0] ANT_G_LAST = 3'd7;
  localparam [ANT_CNT_W-1:0] ANT_CNT_FULL = ANT_OUT_DEPTH[ANT_CNT_W-1:0];
  localparam signed [PC_F_W-1:0] ANT_SH_OFFSET = 7'sd16;
  localparam signed [ANT_Z_W-1:0] ANT_T_HI = (1 <<< (ANT_T_W - 1)) - 1;
  localparam signed [ANT_Z_W-1:0] ANT_T_LO = -(1 <<< (ANT_T_W - 1));
  localparam signed [ANT_T_W:0] ANT_T_ONE = 1;
  localparam signed [ANT_T_W:0] ANT_X_HI = (1 <<< (PC_OUT_W - 1)) - 1;
  localparam signed [ANT_T_W:0] ANT_X_LO = -(1 <<< (PC_OUT_W - 1));

  input wire clk;
  input wire rst_n;

  // Records from the symbols unit
  input wire sym_u_valid;
  output wire ant_u_ready;
  input wire [PC_UVEC_W-1:0] sym_u;
  input wire [PC_F_W-1:0] sym_u_f;
  input wire [ANT_K_W-1:0] sym_u_k;
  input wire [PC_NCODE_W-1:0] sym_u_ncode;
  input wire sym_u_pair;
  input wire [PC_TAG_W-1:0] sym_u_tag;
  input wire [PC_BLK_W-1:0] sym_u_block;
  input wire sym_u_zero;
  input wire sym_u_erased_all;
  input wire sym_u_erased_last;
  input wire sym_u_release;

  // H plane of the pair in use
  output wire ant_h_req;
  output wire ant_h_pair;
  output wire [PC_HADDR_W-1:0] ant_h_addr;
  input wire [PC_HROW_W-1:0] ld_h_ant_rdata;

  // Antenna stream
  output wire m_ant_tvalid;
  input wire m_ant_tready;
  output wire [PC_AXIS_W-1:0] m_ant_tdata;
  output wire [PC_ANT_TUSER_W-1:0] m_ant_tuser;
  output wire m_ant_tlast;

  // Counter events and the release of a pair
  output reg [ANT_SAT_W-1:0] ant_sat_count;
  output reg ant_block_done;
  output reg [PC_NPAIR-1:0] ant_use_done;

  // Record being sent
  reg ant_rec_valid_q;
  reg [PC_UVEC_W-1:0] ant_rec_u_q;
  reg [ANT_SH_W-1:0] ant_rec_sh_q;
  reg [ANT_K_W-1:0] ant_rec_k_q;
  reg [PC_NCODE_W-1:0] ant_rec_ncode_q;
  reg ant_rec_pair_q;
  reg [PC_TAG_W-1:0] ant_rec_tag_q;
  reg [PC_BLK_W-1:0] ant_rec_blk_q;
  reg ant_rec_zero_q;
  reg ant_rec_all_q;
  reg ant_rec_last_q;
  reg ant_rec_rel_q;
  reg [ANT_G_W-1:0] ant_g_q;
  reg [ANT_CNT_W-1:0] ant_cnt_q;
  reg [ANT_K_W-1:0] ant_k_last;

  // Beat pipeline
  reg [ANT_LAT-1:0] ant_bv_q;
  reg [ANT_B_W-1:0] ant_bc_q[0:ANT_LAT-1];
  reg ant_req_q;
  reg ant_pair_q;
  reg [PC_HADDR_W-1:0] ant_addr_q;
  reg [PC_UVEC_W-1:0] ant_u_use_q;
  reg signed [ANT_S1_W-1:0] ant_s1_q[0:PC_NGRP*2*PC_NUSR-1];
  reg signed [ANT_S2_W-1:0] ant_s2_q[0:PC_NGRP*PC_NUSR-1];
  reg signed [ANT_S3_W-1:0] ant_s3_q[0:PC_NGRP*4-1];
  reg signed [ANT_XS_W-1:0] ant_xs_q[0:ANT_NPART-1];
  reg signed [ANT_T_W-1:0] ant_t_q[0:ANT_NPART-1];
  reg [ANT_NPART-1:0] ant_sat_q;

  wire ant_beat;
  wire ant_beat_last;
  wire ant_marker_done;
  wire ant_take;
  wire ant_pop;
  wire [ANT_B_W-1:0] ant_beat_ctl;
  wire [ANT_B_W-1:0] ant_out_ctl = ant_bc_q[ANT_LAT-1];
  wire ant_out_zero = ant_out_ctl[ANT_B_ZERO_BIT];
  wire signed [ANT_PROD_W-1:0] ant_rr[0:PC_NGRP*PC_NUSR-1];
  wire signed [ANT_PROD_W-1:0] ant_ii[0:PC_NGRP*PC_NUSR-1];
  wire signed [ANT_PROD_W-1:0] ant_ri[0:PC_NGRP*PC_NUSR-1];
  wire signed [ANT_PROD_W-1:0] ant_ir[0:PC_NGRP*PC_NUSR-1];
  wire [PC_AXIS_W-1:0] ant_x;
  wire [ANT_NPART-1:0] ant_sat;
  wire [ANT_OUT_CTL_W-1:0] ant_out_ctl_in;
  wire [ANT_OUT_CTL_W-1:0] ant_out_ctl_word;
  reg [ANT_SAT_W-1:0] ant_sat_sum;

  // verilator lint_off UNUSEDSIGNAL
  // F + 16 lies in 0 to 56, so its top bit is always 0
  wire [PC_F_W-1:0] ant_sh_full = sym_u_f + ANT_SH_OFFSET;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // The credit counter stands in for the FIFOs' levels and readies, and the
  // two FIFOs move together
  wire [ANT_OUT_ADDR_W:0] ant_out_level;
  wire [ANT_OUT_ADDR_W:0] ant_ctl_level;
  wire ant_out_ready;
  wire ant_ctl_ready;
  wire ant_ctl_valid;
  // verilator lint_on UNUSEDSIGNAL

  genvar ga;
  genvar gu;
  integer i;
  integer j;

  always @(*) begin
    case (ant_rec_ncode_q)
      PC_N64:  ant_k_last = ANT_K_LAST_64;
      PC_N128: ant_k_last = ANT_K_LAST_128;
      default: ant_k_last = ANT_K_LAST_256;
    endcase
  end

  // Beats and markers
  assign ant_beat = ant_rec_valid_q && !ant_rec_rel_q && (ant_cnt_q != ANT_CNT_FULL);
  assign ant_beat_last = ant_beat && (ant_g_q == ANT_G_LAST);
  assign ant_marker_done = ant_rec_valid_q && ant_rec_rel_q && (ant_cnt_q == {ANT_CNT_W{1'b0}});
  assign ant_u_ready = !ant_rec_valid_q || ant_beat_last || ant_marker_done;
  assign ant_take = sym_u_valid && ant_u_ready;
  assign ant_pop = m_ant_tvalid && m_ant_tready;

  assign ant_beat_ctl[ANT_B_ZERO_BIT] = ant_rec_zero_q;
  assign ant_beat_ctl[ANT_B_FIRST_BIT] = (ant_g_q == {ANT_G_W{1'b0}});
  assign ant_beat_ctl[ANT_B_LAST_BIT] = (ant_g_q == ANT_G_LAST) && (ant_rec_k_q == ant_k_last);
  assign ant_beat_ctl[ANT_B_ERASED_BIT] = ant_rec_all_q ||
      (ant_rec_last_q && (ant_g_q == ANT_G_LAST));
  assign ant_beat_ctl[ANT_B_TAG_LSB+:PC_TAG_W] = ant_rec_tag_q;
  assign ant_beat_ctl[ANT_B_BLK_LSB+:PC_BLK_W] = ant_rec_blk_q;
  assign ant_beat_ctl[ANT_B_SH_LSB+:ANT_SH_W] = ant_rec_sh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_rec_valid_q <= 1'b0;
      ant_rec_rel_q <= 1'b0;
      ant_g_q <= {ANT_G_W{1'b0}};
      ant_cnt_q <= {ANT_CNT_W{1'b0}};
      ant_req_q <= 1'b0;
      ant_bv_q <= {ANT_LAT{1'b0}};
      ant_use_done <= {PC_NPAIR{1'b0}};
      ant_block_done <= 1'b0;
      ant_sat_count <= {ANT_SAT_W{1'b0}};
    end else begin
      if (ant_take) begin
        ant_rec_valid_q <= 1'b1;
        ant_rec_rel_q <= sym_u_release;
        ant_g_q <= {ANT_G_W{1'b0}};
      end else begin
        if (ant_beat_last || ant_marker_done) begin
          ant_rec_valid_q <= 1'b0;
        end
        if (ant_beat) begin
          ant_g_q <= ant_g_q + 1'b1;
        end
      end

      if (ant_beat && !ant_pop) begin
        ant_cnt_q <= ant_cnt_q + 1'b1;
      end else if (ant_pop && !ant_beat) begin
        ant_cnt_q <= ant_cnt_q - 1'b1;
      end

      ant_req_q <= ant_beat && !ant_rec_zero_q;
      ant_bv_q <= {ant_bv_q[ANT_LAT-2:0], ant_beat};

      ant_use_done[0] <= ant_marker_done && !ant_rec_pair_q;
      ant_use_done[1] <= ant_marker_done && ant_rec_pair_q;
      ant_block_done <= ant_pop && m_ant_tlast;
      ant_sat_count <= ant_sat_sum;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_rec_k_q <= {ANT_K_W{1'b0}};
      ant_rec_ncode_q <= {PC_NCODE_W{1'b0}};
      ant_rec_pair_q <= 1'b0;
      ant_rec_tag_q <= {PC_TAG_W{1'b0}};
      ant_rec_blk_q <= {PC_BLK_W{1'b0}};
      ant_rec_zero_q <= 1'b0;
      ant_rec_all_q <= 1'b0;
      ant_rec_last_q <= 1'b0;
      ant_pair_q <= 1'b0;
      for (i = 0; i < ANT_LAT; i = i + 1) begin
        ant_bc_q[i] <= {ANT_B_W{1'b0}};
      end
    end else begin
      if (ant_take) begin
        ant_rec_k_q <= sym_u_k;
        ant_rec_ncode_q <= sym_u_ncode;
        ant_rec_pair_q <= sym_u_pair;
        ant_rec_tag_q <= sym_u_tag;
        ant_rec_blk_q <= sym_u_block;
        ant_rec_zero_q <= sym_u_zero;
        ant_rec_all_q <= sym_u_erased_all;
        ant_rec_last_q <= sym_u_erased_last;
      end
      if (ant_beat) begin
        ant_pair_q <= ant_rec_pair_q;
      end
      ant_bc_q[0] <= ant_beat_ctl;
      for (i = 1; i < ANT_LAT; i = i + 1) begin
        ant_bc_q[i] <= ant_bc_q[i-1];
      end
    end
  end

  always @(posedge clk) begin
    if (ant_take) begin
      ant_rec_u_q <= sym_u;
      ant_rec_sh_q <= ant_sh_full[ANT_SH_W-1:0];
    end
    if (ant_beat) begin
      ant_addr_q <= {ant_rec_k_q, ant_g_q};
    end

    // The record can be replaced once its last beat is issued, so its
    // symbols are copied when the first beat is one stage short of the data
    if (ant_bv_q[1] && ant_bc_q[1][ANT_B_FIRST_BIT]) begin
      ant_u_use_q <= ant_rec_u_q;
    end
  end

  assign ant_h_req  = ant_req_q;
  assign ant_h_pair = ant_pair_q;
  assign ant_h_addr = ant_addr_q;

  // Products conj(h[a][u]) u18[u], eight antennas by eight users
  generate
    for (ga = 0; ga < PC_NGRP; ga = ga + 1) begin : g_ant
      for (gu = 0; gu < PC_NUSR; gu = gu + 1) begin : g_usr
        bz_cmul #(
            .A_W(PC_CHN_W),
            .B_W(PC_U_W)
        ) u_cmul (
            .clk    (clk),
            .cmul_a (ld_h_ant_rdata[ga*PC_HWORD_W+gu*PC_HCPLX_W+:PC_HCPLX_W]),
            .cmul_b (ant_u_use_q[gu*2*PC_U_W+:2*PC_U_W]),
            .cmul_rr(ant_rr[ga*PC_NUSR+gu]),
            .cmul_ii(ant_ii[ga*PC_NUSR+gu]),
            .cmul_ri(ant_ri[ga*PC_NUSR+gu]),
            .cmul_ir(ant_ir[ga*PC_NUSR+gu])
        );
      end
    end
  endgenerate

  // Sum stages: the two parts of a product, then pairs of users
  always @(posedge clk) begin
    for (i = 0; i < PC_NGRP * PC_NUSR; i = i + 1) begin
      ant_s1_q[2*i]   <= ant_rr[i] + ant_ii[i];
      ant_s1_q[2*i+1] <= ant_ri[i] - ant_ir[i];
    end
    for (i = 0; i < PC_NGRP * PC_NUSR / 2; i = i + 1) begin
      ant_s2_q[2*i]   <= ant_s1_q[4*i] + ant_s1_q[4*i+2];
      ant_s2_q[2*i+1] <= ant_s1_q[4*i+1] + ant_s1_q[4*i+3];
    end
    for (i = 0; i < PC_NGRP * 2; i = i + 1) begin
      ant_s3_q[2*i]   <= ant_s2_q[4*i] + ant_s2_q[4*i+2];
      ant_s3_q[2*i+1] <= ant_s2_q[4*i+1] + ant_s2_q[4*i+3];
    end
    for (i = 0; i < PC_NGRP; i = i + 1) begin
      ant_xs_q[2*i]   <= ant_s3_q[4*i] + ant_s3_q[4*i+2];
      ant_xs_q[2*i+1] <= ant_s3_q[4*i+1] + ant_s3_q[4*i+3];
    end
  end

  // Shift by F: t = fl(xs 2^17, F + 16) is fl(2 xs, F), clamped to 18 bits,
  // which keeps every value that can round into 16 bits
  function automatic [ANT_T_W-1:0] ant_shift;
    input signed [ANT_XS_W-1:0] value;
    input [ANT_SH_W-1:0] sh;
    reg signed [ANT_Z_W-1:0] z;
    begin
      z = $signed({value, {ANT_PRE_W{1'b0}}}) >>> sh;
      if (z > ANT_T_HI) begin
        ant_shift = ANT_T_HI[ANT_T_W-1:0];
      end else if (z < ANT_T_LO) begin
        ant_shift = ANT_T_LO[ANT_T_W-1:0];
      end else begin
        ant_shift = z[ANT_T_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    for (i = 0; i < ANT_NPART; i = i + 1) begin
      ant_t_q[i] <= ant_shift(ant_xs_q[i], ant_bc_q[ANT_LAT-2][ANT_B_SH_LSB+:ANT_SH_W]);
    end
  end

  // Round half up and saturate, t = fl(2 xs, F) gives rnd(xs, F) = fl(t + 1, 1)
  generate
    for (ga = 0; ga < ANT_NPART; ga = ga + 1) begin : g_out
      wire signed [ANT_T_W:0] ant_r = ($signed(
          {ant_t_q[ga][ANT_T_W-1], ant_t_q[ga]}
      ) + ANT_T_ONE) >>> 1;
      wire ant_hi = (ant_r > ANT_X_HI);
      wire ant_lo = (ant_r < ANT_X_LO);
      assign ant_x[ga*PC_OUT_W+:PC_OUT_W] = ant_out_zero ? {PC_OUT_W{1'b0}} :
          ant_hi ? ANT_X_HI[PC_OUT_W-1:0] : ant_lo ? ANT_X_LO[PC_OUT_W-1:0] :
          ant_r[PC_OUT_W-1:0];
      assign ant_sat[ga] = !ant_out_zero && (ant_hi || ant_lo);
    end
  endgenerate

  // Saturated parts of a beat, counted as it is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_sat_q <= {ANT_NPART{1'b0}};
    end else begin
      ant_sat_q <= ant_bv_q[ANT_LAT-1] ? ant_sat : {ANT_NPART{1'b0}};
    end
  end

  always @(*) begin
    ant_sat_sum = {ANT_SAT_W{1'b0}};
    for (j = 0; j < ANT_NPART; j = j + 1) begin
      ant_sat_sum = ant_sat_sum + {{(ANT_SAT_W - 1) {1'b0}}, ant_sat_q[j]};
    end
  end

  // Output FIFO, TUSER {erased, tag, block}. Data and control are held
  // apart to keep each array within the size synthesis maps to flops.
  assign ant_out_ctl_in = {
    ant_out_ctl[ANT_B_LAST_BIT],
    ant_out_ctl[ANT_B_ERASED_BIT],
    ant_out_ctl[ANT_B_TAG_LSB+:PC_TAG_W],
    ant_out_ctl[ANT_B_BLK_LSB+:PC_BLK_W]
  };

  bz_fifo #(
      .WIDTH (PC_AXIS_W),
      .DEPTH (ANT_OUT_DEPTH),
      .ADDR_W(ANT_OUT_ADDR_W)
  ) u_out_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ant_bv_q[ANT_LAT-1]),
      .fifo_in_ready (ant_out_ready),
      .fifo_in_data  (ant_x),
      .fifo_out_valid(m_ant_tvalid),
      .fifo_out_ready(m_ant_tready),
      .fifo_out_data (m_ant_tdata),
      .fifo_level    (ant_out_level)
  );

  bz_fifo #(
      .WIDTH (ANT_OUT_CTL_W),
      .DEPTH (ANT_OUT_DEPTH),
      .ADDR_W(ANT_OUT_ADDR_W)
  ) u_out_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ant_bv_q[ANT_LAT-1]),
      .fifo_in_ready (ant_ctl_ready),
      .fifo_in_data  (ant_out_ctl_in),
      .fifo_out_valid(ant_ctl_valid),
      .fifo_out_ready(m_ant_tready),
      .fifo_out_data (ant_out_ctl_word),
      .fifo_level    (ant_ctl_level)
  );

  assign m_ant_tuser = ant_out_ctl_word[PC_ANT_TUSER_W-1:0];
  assign m_ant_tlast = ant_out_ctl_word[ANT_OUT_CTL_W-1];

endmodule
