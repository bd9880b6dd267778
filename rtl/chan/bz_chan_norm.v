// Block exponent, rounding and G storage for one subcarrier per cycle.
// We take the largest diagonal over the active users, derive the exponent s
// from its bit length, round and saturate all 36 entries by s and write them
// with s into one of the three G buffers. The solver reads whole G words and
// the matched filter reads s alone from its own exponent array.
module bz_chan_norm (
    clk,
    rst_n,
    norm_in_valid,
    norm_in_gd,
    norm_in_go,
    norm_in_mask,
    norm_in_k,
    norm_in_gbuf,
    norm_wr_valid,
    seq_g_rd_en,
    seq_g_rd_buf,
    seq_g_rd_addr,
    chan_g_rd_data,
    mf_gexp_rd_en,
    mf_gexp_rd_buf,
    mf_gexp_rd_addr,
    chan_gexp_rd_data
);

  `include "bz_defs.vh"
  `include "bz_chan.vh"

  // Entry width. The distributed build passes wider combined sums.
  parameter integer NORM_ACC_W = BZ_GACC_W;

  localparam integer NORM_GD_BUS_W = BZ_NUSR * NORM_ACC_W;
  localparam integer NORM_GO_BUS_W = 2 * BZ_NOFF * NORM_ACC_W;
  localparam integer NORM_SH_W = NORM_ACC_W + 2;

  input wire clk;
  input wire rst_n;
  input wire norm_in_valid;
  input wire [NORM_GD_BUS_W-1:0] norm_in_gd;
  input wire [NORM_GO_BUS_W-1:0] norm_in_go;
  input wire [BZ_NUSR-1:0] norm_in_mask;
  input wire [CHAN_K_W-1:0] norm_in_k;
  input wire [CHAN_GBUF_W-1:0] norm_in_gbuf;
  output wire norm_wr_valid;
  input wire seq_g_rd_en;
  input wire [CHAN_GBUF_W-1:0] seq_g_rd_buf;
  input wire [CHAN_K_W-1:0] seq_g_rd_addr;
  output wire [BZ_G_W-1:0] chan_g_rd_data;
  input wire mf_gexp_rd_en;
  input wire [CHAN_GBUF_W-1:0] mf_gexp_rd_buf;
  input wire [CHAN_K_W-1:0] mf_gexp_rd_addr;
  output wire [BZ_GEXP_W-1:0] chan_gexp_rd_data;

  // Bit length minus 16, floored at 0. Twelve-bit estimates keep every
  // diagonal below 2^30, so the clamp at 15 only guards the combiner's input.
  function [BZ_GEXP_W-1:0] norm_exponent;
    input [NORM_ACC_W-1:0] value;
    integer bit_idx;
    begin
      norm_exponent = {BZ_GEXP_W{1'b0}};
      for (bit_idx = BZ_GMANT_TOP; bit_idx < NORM_ACC_W; bit_idx = bit_idx + 1) begin
        if (value[bit_idx]) begin
          norm_exponent = (bit_idx + 1 - BZ_GMANT_TOP > CHAN_EXP_MAX) ? CHAN_EXP_MAX :
              bit_idx[BZ_GEXP_W-1:0] + 1'b1 - BZ_GMANT_TOP[BZ_GEXP_W-1:0];
        end
      end
    end
  endfunction

  function [NORM_ACC_W-1:0] norm_umax;
    input [NORM_ACC_W-1:0] left;
    input [NORM_ACC_W-1:0] right;
    begin
      norm_umax = (left > right) ? left : right;
    end
  endfunction

  function [BZ_MANT_W-1:0] norm_sat;
    input [NORM_SH_W-1:0] value;
    reg over;
    reg under;
    begin
      under = value[NORM_SH_W-1] && !(&value[NORM_SH_W-2:BZ_MANT_W-1]);
      over  = !value[NORM_SH_W-1] && (|value[NORM_SH_W-2:BZ_MANT_W-1]);
      if (over) begin
        norm_sat = {1'b0, {(BZ_MANT_W - 1) {1'b1}}};
      end else if (under) begin
        norm_sat = {1'b1, {(BZ_MANT_W - 1) {1'b0}}};
      end else begin
        norm_sat = value[BZ_MANT_W-1:0];
      end
    end
  endfunction

  integer idx;
  genvar gi;

  // Input registers
  reg norm_valid_s1;
  reg [NORM_GD_BUS_W-1:0] norm_gd_s1;
  reg [NORM_GO_BUS_W-1:0] norm_go_s1;
  reg [BZ_NUSR-1:0] norm_mask_s1;
  reg [CHAN_K_W-1:0] norm_k_s1;
  reg [CHAN_GBUF_W-1:0] norm_gbuf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s1 <= 1'b0;
      norm_mask_s1  <= {BZ_NUSR{1'b0}};
      norm_k_s1     <= {CHAN_K_W{1'b0}};
      norm_gbuf_s1  <= {CHAN_GBUF_W{1'b0}};
    end else begin
      norm_valid_s1 <= norm_in_valid;
      if (norm_in_valid) begin
        norm_mask_s1 <= norm_in_mask;
        norm_k_s1    <= norm_in_k;
        norm_gbuf_s1 <= norm_in_gbuf;
      end
    end
  end

  always @(posedge clk) begin
    if (norm_in_valid) begin
      norm_gd_s1 <= norm_in_gd;
      norm_go_s1 <= norm_in_go;
    end
  end

  // Active diagonals, two levels of the maximum tree
  wire [NORM_ACC_W-1:0] norm_active_s1[0:BZ_NUSR-1];
  wire [NORM_ACC_W-1:0] norm_pair_s1[0:3];
  wire [NORM_ACC_W-1:0] norm_quad_s1[0:1];

  generate
    for (gi = 0; gi < BZ_NUSR; gi = gi + 1) begin : g_active
      assign norm_active_s1[gi] = norm_mask_s1[gi] ? norm_gd_s1[gi*NORM_ACC_W+:NORM_ACC_W] :
          {NORM_ACC_W{1'b0}};
    end
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_pair
      assign norm_pair_s1[gi] = norm_umax(norm_active_s1[2*gi], norm_active_s1[2*gi+1]);
    end
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_quad
      assign norm_quad_s1[gi] = norm_umax(norm_pair_s1[2*gi], norm_pair_s1[2*gi+1]);
    end
  endgenerate

  // Two partial maxima
  reg norm_valid_s2;
  reg [NORM_ACC_W-1:0] norm_quad0_s2;
  reg [NORM_ACC_W-1:0] norm_quad1_s2;
  reg [NORM_GD_BUS_W-1:0] norm_gd_s2;
  reg [NORM_GO_BUS_W-1:0] norm_go_s2;
  reg [CHAN_K_W-1:0] norm_k_s2;
  reg [CHAN_GBUF_W-1:0] norm_gbuf_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s2 <= 1'b0;
      norm_k_s2     <= {CHAN_K_W{1'b0}};
      norm_gbuf_s2  <= {CHAN_GBUF_W{1'b0}};
    end else begin
      norm_valid_s2 <= norm_valid_s1;
      if (norm_valid_s1) begin
        norm_k_s2    <= norm_k_s1;
        norm_gbuf_s2 <= norm_gbuf_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (norm_valid_s1) begin
      norm_quad0_s2 <= norm_quad_s1[0];
      norm_quad1_s2 <= norm_quad_s1[1];
      norm_gd_s2    <= norm_gd_s1;
      norm_go_s2    <= norm_go_s1;
    end
  end

  // Block exponent
  reg norm_valid_s3;
  reg [BZ_GEXP_W-1:0] norm_exp_s3;
  reg [NORM_GD_BUS_W-1:0] norm_gd_s3;
  reg [NORM_GO_BUS_W-1:0] norm_go_s3;
  reg [CHAN_K_W-1:0] norm_k_s3;
  reg [CHAN_GBUF_W-1:0] norm_gbuf_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s3 <= 1'b0;
      norm_k_s3     <= {CHAN_K_W{1'b0}};
      norm_gbuf_s3  <= {CHAN_GBUF_W{1'b0}};
    end else begin
      norm_valid_s3 <= norm_valid_s2;
      if (norm_valid_s2) begin
        norm_k_s3    <= norm_k_s2;
        norm_gbuf_s3 <= norm_gbuf_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (norm_valid_s2) begin
      norm_exp_s3  <= norm_exponent(norm_umax(norm_quad0_s2, norm_quad1_s2));
      norm_gd_s3   <= norm_gd_s2;
      norm_go_s3   <= norm_go_s2;
    end
  end

  // Shift 2X right by s so that the next stage rounds with one add.
  // Values 0..7 are the diagonals, then Re and Im of each off-diagonal.
  wire [NORM_ACC_W-1:0] norm_raw_s3[0:CHAN_NVAL-1];

  generate
    for (gi = 0; gi < BZ_NUSR; gi = gi + 1) begin : g_raw_diag
      assign norm_raw_s3[gi] = norm_gd_s3[gi*NORM_ACC_W+:NORM_ACC_W];
    end
    for (gi = 0; gi < 2 * BZ_NOFF; gi = gi + 1) begin : g_raw_off
      assign norm_raw_s3[BZ_NUSR+gi] = norm_go_s3[gi*NORM_ACC_W+:NORM_ACC_W];
    end
  endgenerate

  reg norm_valid_s4;
  reg [BZ_GEXP_W-1:0] norm_exp_s4;
  reg [NORM_SH_W-1:0] norm_half_s4[0:CHAN_NVAL-1];
  reg [CHAN_K_W-1:0] norm_k_s4;
  reg [CHAN_GBUF_W-1:0] norm_gbuf_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s4 <= 1'b0;
      norm_k_s4     <= {CHAN_K_W{1'b0}};
      norm_gbuf_s4  <= {CHAN_GBUF_W{1'b0}};
    end else begin
      norm_valid_s4 <= norm_valid_s3;
      if (norm_valid_s3) begin
        norm_k_s4    <= norm_k_s3;
        norm_gbuf_s4 <= norm_gbuf_s3;
      end
    end
  end

  always @(posedge clk) begin
    if (norm_valid_s3) begin
      for (idx = 0; idx < CHAN_NVAL; idx = idx + 1) begin
        norm_half_s4[idx] <= $signed({norm_raw_s3[idx][NORM_ACC_W-1], norm_raw_s3[idx], 1'b0}) >>>
            norm_exp_s3;
      end
      norm_exp_s4  <= norm_exp_s3;
    end
  end

  // Round half up, with the add split over two stages. Synthesis builds the
  // increment as one ripple chain, which together with the saturation missed
  // setup after layout. Stage 5 adds the one to the low half and keeps its
  // carry, and stage 6 carries it into the high half and saturates.
  localparam integer NORM_LOW_W = NORM_SH_W / 2;
  localparam integer NORM_HIGH_W = NORM_SH_W - NORM_LOW_W;
  localparam integer NORM_RND_W = NORM_SH_W - 1;

  reg norm_valid_s5;
  reg [NORM_LOW_W-2:0] norm_low_s5[0:CHAN_NVAL-1];
  reg [NORM_HIGH_W-1:0] norm_high_s5[0:CHAN_NVAL-1];
  reg [CHAN_NVAL-1:0] norm_carry_s5;
  reg [BZ_GEXP_W-1:0] norm_exp_s5;
  reg [CHAN_K_W-1:0] norm_k_s5;
  reg [CHAN_GBUF_W-1:0] norm_gbuf_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s5 <= 1'b0;
      norm_k_s5     <= {CHAN_K_W{1'b0}};
      norm_gbuf_s5  <= {CHAN_GBUF_W{1'b0}};
    end else begin
      norm_valid_s5 <= norm_valid_s4;
      if (norm_valid_s4) begin
        norm_k_s5    <= norm_k_s4;
        norm_gbuf_s5 <= norm_gbuf_s4;
      end
    end
  end

  reg [NORM_LOW_W:0] norm_low_sum_s4[0:CHAN_NVAL-1];

  always @(*) begin
    for (idx = 0; idx < CHAN_NVAL; idx = idx + 1) begin
      norm_low_sum_s4[idx] = {1'b0, norm_half_s4[idx][NORM_LOW_W-1:0]} + {{NORM_LOW_W{1'b0}}, 1'b1};
    end
  end

  // Bit 0 of the sum is dropped by the halving
  always @(posedge clk) begin
    if (norm_valid_s4) begin
      for (idx = 0; idx < CHAN_NVAL; idx = idx + 1) begin
        norm_low_s5[idx]   <= norm_low_sum_s4[idx][NORM_LOW_W-1:1];
        norm_carry_s5[idx] <= norm_low_sum_s4[idx][NORM_LOW_W];
        norm_high_s5[idx]  <= norm_half_s4[idx][NORM_SH_W-1:NORM_LOW_W];
      end
      norm_exp_s5  <= norm_exp_s4;
    end
  end

  // Carry, saturate and pack the G word
  reg [NORM_HIGH_W-1:0] norm_high_sum_s5[0:CHAN_NVAL-1];
  reg [NORM_RND_W-1:0] norm_rnd_s5[0:CHAN_NVAL-1];
  reg [BZ_MANT_W-1:0] norm_mant_s5[0:CHAN_NVAL-1];
  reg [BZ_G_W-1:0] norm_word_s5;

  always @(*) begin
    for (idx = 0; idx < CHAN_NVAL; idx = idx + 1) begin
      norm_high_sum_s5[idx] = norm_high_s5[idx] + {{(NORM_HIGH_W - 1) {1'b0}}, norm_carry_s5[idx]};
      norm_rnd_s5[idx] = {norm_high_sum_s5[idx], norm_low_s5[idx]};
      norm_mant_s5[idx] = norm_sat({norm_rnd_s5[idx][NORM_RND_W-1], norm_rnd_s5[idx]});
    end
    norm_word_s5 = {BZ_G_W{1'b0}};
    for (idx = 0; idx < BZ_NUSR; idx = idx + 1) begin
      norm_word_s5[idx*BZ_MANT_W+:BZ_MANT_W] = norm_mant_s5[idx];
    end
    for (idx = 0; idx < BZ_NOFF; idx = idx + 1) begin
      norm_word_s5[BZ_GDIAG_W+idx*BZ_CPLX_W+:BZ_MANT_W] = norm_mant_s5[BZ_NUSR+2*idx];
      norm_word_s5[BZ_GDIAG_W+idx*BZ_CPLX_W+BZ_MANT_W+:BZ_MANT_W] = norm_mant_s5[BZ_NUSR+2*idx+1];
    end
    norm_word_s5[BZ_G_W-1-:BZ_GEXP_W] = norm_exp_s5;
  end

  reg norm_valid_s6;
  reg [BZ_G_W-1:0] norm_word_s6;
  reg [CHAN_K_W-1:0] norm_k_s6;
  // verilator lint_off UNUSEDSIGNAL  // the checker reads the buffer written
  reg [CHAN_GBUF_W-1:0] norm_gbuf_s6;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s6 <= 1'b0;
      norm_gbuf_s6  <= {CHAN_GBUF_W{1'b0}};
    end else begin
      norm_valid_s6 <= norm_valid_s5;
      if (norm_valid_s5) begin
        norm_gbuf_s6 <= norm_gbuf_s5;
      end
    end
  end

  always @(posedge clk) begin
    if (norm_valid_s5) begin
      norm_word_s6 <= norm_word_s5;
      norm_k_s6    <= norm_k_s5;
    end
  end

  assign norm_wr_valid = norm_valid_s6;

  // G buffers, each split into slices that fit the RAM macros. The loader
  // never writes a buffer that the solver may read, so a write in the same
  // cycle as a read of the same buffer cannot happen, and the checker asserts it.
  reg [CHAN_GBUF_W-1:0] norm_g_rd_buf_q;
  reg [CHAN_GBUF_W-1:0] norm_exp_rd_buf_q;
  wire [BZ_NGBUF*BZ_G_W-1:0] norm_g_rd_all;
  wire [BZ_NGBUF*BZ_GEXP_W-1:0] norm_exp_rd_all;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_g_rd_buf_q   <= {CHAN_GBUF_W{1'b0}};
      norm_exp_rd_buf_q <= {CHAN_GBUF_W{1'b0}};
    end else begin
      if (seq_g_rd_en) begin
        norm_g_rd_buf_q <= seq_g_rd_buf;
      end
      if (mf_gexp_rd_en) begin
        norm_exp_rd_buf_q <= mf_gexp_rd_buf;
      end
    end
  end

  generate
    for (gi = 0; gi < BZ_NGBUF; gi = gi + 1) begin : g_buf
      // Write strobes, decoded a stage early. The exponent RAM takes a copy
      // of its own, so that its address select does not share the fan-out of
      // the G slices.
      (* keep *) reg buf_wr_s6;
      (* keep *) reg buf_exp_wr_s6;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_wr_s6 <= 1'b0;
          buf_exp_wr_s6 <= 1'b0;
        end else begin
          buf_wr_s6 <= norm_valid_s5 && (norm_gbuf_s5 == gi);
          buf_exp_wr_s6 <= norm_valid_s5 && (norm_gbuf_s5 == gi);
        end
      end

      wire buf_g_rd = seq_g_rd_en && (seq_g_rd_buf == gi);
      wire buf_exp_rd = mf_gexp_rd_en && (mf_gexp_rd_buf == gi);
      genvar si;

      for (si = 0; si < CHAN_G_NSLICE; si = si + 1) begin : g_slice
        localparam integer SLICE_W = (si == CHAN_G_NSLICE - 1) ?
            BZ_G_W - si * CHAN_G_SLICE_W : CHAN_G_SLICE_W;

        bz_ram_sp #(
            .WIDTH (SLICE_W),
            .DEPTH (CHAN_G_DEPTH),
            .ADDR_W(CHAN_K_W)
        ) u_g_ram (
            .clk(clk),
            .ram_en(buf_wr_s6 || buf_g_rd),
            .ram_we(buf_wr_s6),
            .ram_addr(buf_wr_s6 ? norm_k_s6 : seq_g_rd_addr),
            .ram_wdata(norm_word_s6[si*CHAN_G_SLICE_W+:SLICE_W]),
            .ram_rdata(norm_g_rd_all[gi*BZ_G_W+si*CHAN_G_SLICE_W+:SLICE_W])
        );
      end

      bz_ram_sp #(
          .WIDTH (BZ_GEXP_W),
          .DEPTH (CHAN_G_DEPTH),
          .ADDR_W(CHAN_K_W)
      ) u_exp_ram (
          .clk(clk),
          .ram_en(buf_exp_wr_s6 || buf_exp_rd),
          .ram_we(buf_exp_wr_s6),
          .ram_addr(buf_exp_wr_s6 ? norm_k_s6 : mf_gexp_rd_addr),
          .ram_wdata(norm_word_s6[BZ_G_W-1-:BZ_GEXP_W]),
          .ram_rdata(norm_exp_rd_all[gi*BZ_GEXP_W+:BZ_GEXP_W])
      );
    end
  endgenerate

  // Read data of the buffer addressed one cycle earlier
  reg [BZ_G_W-1:0] norm_g_rd_mux;
  reg [BZ_GEXP_W-1:0] norm_exp_rd_mux;

  always @(*) begin
    case (norm_g_rd_buf_q)
      2'd1: norm_g_rd_mux = norm_g_rd_all[BZ_G_W+:BZ_G_W];
      2'd2: norm_g_rd_mux = norm_g_rd_all[2*BZ_G_W+:BZ_G_W];
      default: norm_g_rd_mux = norm_g_rd_all[0+:BZ_G_W];
    endcase
    case (norm_exp_rd_buf_q)
      2'd1: norm_exp_rd_mux = norm_exp_rd_all[BZ_GEXP_W+:BZ_GEXP_W];
      2'd2: norm_exp_rd_mux = norm_exp_rd_all[2*BZ_GEXP_W+:BZ_GEXP_W];
      default: norm_exp_rd_mux = norm_exp_rd_all[0+:BZ_GEXP_W];
    endcase
  end

  assign chan_g_rd_data = norm_g_rd_mux;
  assign chan_gexp_rd_data = norm_exp_rd_mux;

endmodule
