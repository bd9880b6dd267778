// Transform engine: IDFT of the solver's corrections, DFT of the soft symbols.
// Each stage runs at the N of the frame inside it and changes N only when it
// is empty. The DFT cannot hold back its input, so a frame of another N waits
// at the IDFT input until it can no longer catch up with the frames ahead of
// it, in the IDFT and, through the demapper's fixed latency, in the DFT.
module bz_xform (
    clk,
    rst_n,
    sol_e_valid,
    sol_e_data,
    sol_e_pt,
    sol_e_first,
    sol_e_last,
    xf_idft_pop,
    xf_i_valid,
    dm_i_ready,
    xf_i_data,
    xf_i_n,
    xf_i_c,
    xf_i_pt,
    xf_i_first,
    xf_i_last,
    dm_d_valid,
    dm_d_data,
    dm_d_n,
    dm_d_c,
    dm_d_pt,
    dm_d_first,
    dm_d_last,
    xf_xb_wr_en,
    xf_xb_hdl,
    xf_xb_addr,
    xf_xb_wr_data,
    xf_xb_last
);
  `include "bz_defs.vh"
  `include "bz_xf.vh"
  input wire clk;
  input wire rst_n;
  input wire sol_e_valid;
  input wire [BZ_Z_W-1:0] sol_e_data;
  input wire [BZ_PT_W-1:0] sol_e_pt;
  input wire sol_e_first;
  // Frames end by count; the checker compares the flag with it
  // verilator lint_off UNUSEDSIGNAL
  input wire sol_e_last;
  // verilator lint_on UNUSEDSIGNAL
  output wire xf_idft_pop;
  output reg xf_i_valid;
  input wire dm_i_ready;
  output reg [XF_SAMPLE_W-1:0] xf_i_data;
  output reg [BZ_LOG2NMAX-1:0] xf_i_n;
  output reg [1:0] xf_i_c;
  output reg [BZ_PT_W-1:0] xf_i_pt;
  output reg xf_i_first;
  output reg xf_i_last;
  input wire dm_d_valid;
  input wire [XF_SAMPLE_W-1:0] dm_d_data;
  // Positions are counted here; the checker compares the indices with them
  // verilator lint_off UNUSEDSIGNAL
  input wire [BZ_LOG2NMAX-1:0] dm_d_n;
  input wire [1:0] dm_d_c;
  input wire dm_d_last;
  // verilator lint_on UNUSEDSIGNAL
  input wire [BZ_PT_W-1:0] dm_d_pt;
  input wire dm_d_first;
  output reg xf_xb_wr_en;
  output reg [BZ_HDL_W-1:0] xf_xb_hdl;
  output reg [BZ_LOG2NMAX-1:0] xf_xb_addr;
  output reg [BZ_Z_W-1:0] xf_xb_wr_data;
  output reg xf_xb_last;

  reg [1:0] xf_incode_q;
  reg [1:0] xf_dncode_q;
  reg [XF_PEND_W-1:0] xf_pend_q;
  reg [1:0] xf_prev_ncode_q;
  reg [XF_GAP_W-1:0] xf_gap_q;
  reg [1:0] xf_nf_ncode_q;
  reg [XF_GAP_W-1:0] xf_nf_gap_q;
  reg [XF_SETTLE_W-1:0] xf_settle_q;
  reg [XF_POS_W-1:0] xf_ipos_q;
  reg xf_d_valid_q;
  reg [XF_SAMPLE_W-1:0] xf_d_data_q;
  reg [BZ_PT_W-1:0] xf_d_pt_q;
  reg xf_d_first_q;
  reg [XF_POS_W-1:0] xf_dpos_q;
  reg [BZ_Z_W-XF_SAMPLE_W-1:0] xf_acc_q;

  wire xf_ib_valid;
  wire xf_ib_take;
  wire [XF_SAMPLE_W-1:0] xf_ib_data;
  wire [BZ_PT_W-1:0] xf_ib_pt;
  wire xf_ib_first;
  wire xf_idft_out_valid;
  wire [XF_SAMPLE_W-1:0] xf_idft_out_data;
  wire [BZ_PT_W-1:0] xf_idft_out_pt;
  wire xf_idft_out_first;
  wire xf_dft_out_valid;
  wire [XF_SAMPLE_W-1:0] xf_dft_out_data;
  // Only the handle and N code are needed at the write port
  // verilator lint_off UNUSEDSIGNAL
  wire [BZ_PT_W-1:0] xf_dft_out_pt;
  // verilator lint_on UNUSEDSIGNAL
  wire xf_dft_out_first;

  function [XF_POS_W-1:0] last_pos;
    input [1:0] ncode;
    last_pos = (ncode == BZ_N64) ? 10'd255 : (ncode == BZ_N128) ? 10'd511 : 10'd1023;
  endfunction

  // Least spacing, in enabled cycles from the last input of one frame to the
  // first input of a smaller frame, at which the smaller frame reaches no stage
  // that still holds the larger one. A larger frame never catches up, and the
  // settling wait covers it. The DFT figures add the difference of the IDFT
  // latencies, because the DFT sees the frames as the IDFT sends them out.
  function [XF_GAP_W-1:0] idft_gap;
    input [1:0] from_code;
    input [1:0] to_code;
    case ({from_code, to_code})
      {BZ_N128, BZ_N64}:  idft_gap = 11'd395;
      {BZ_N256, BZ_N64}:  idft_gap = 11'd909;
      {BZ_N256, BZ_N128}: idft_gap = 11'd774;
      default:            idft_gap = 11'd0;
    endcase
  endfunction

  function [XF_GAP_W-1:0] dft_gap;
    input [1:0] from_code;
    input [1:0] to_code;
    case ({from_code, to_code})
      {BZ_N128, BZ_N64}:  dft_gap = 11'd529;
      {BZ_N256, BZ_N64}:  dft_gap = 11'd1556;
      {BZ_N256, BZ_N128}: dft_gap = 11'd1031;
      default:            dft_gap = 11'd0;
    endcase
  endfunction

  // IDFT input
  bz_xf_ibuf u_ibuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .sol_e_valid    (sol_e_valid),
      .sol_e_data     (sol_e_data),
      .sol_e_pt       (sol_e_pt),
      .sol_e_first    (sol_e_first),
      .xf_idft_pop    (xf_idft_pop),
      .xf_ib_out_valid(xf_ib_valid),
      .xf_ib_out_take (xf_ib_take),
      .xf_ib_out_data (xf_ib_data),
      .xf_ib_out_pt   (xf_ib_pt),
      .xf_ib_out_first(xf_ib_first)
  );

  // A new N is set at the IDFT input once the previous frame is in. Its first
  // sample then waits for the change to reach every stage ahead of it and for
  // the spacing from the frames of the old N.
  wire [1:0] xf_ib_ncode = xf_ib_pt[BZ_PT_NCODE_LSB+:2];
  wire xf_ib_nf = !xf_ib_pt[BZ_PT_FINAL_BIT];
  wire xf_size_change = xf_ib_valid && xf_ib_first && (xf_ib_ncode != xf_incode_q);
  wire xf_idft_clear = (xf_prev_ncode_q == xf_incode_q) || (xf_gap_q >= idft_gap(xf_prev_ncode_q, xf_incode_q));
  wire xf_dft_clear = !xf_ib_nf || (xf_pend_q == {XF_PEND_W{1'b0}}) || (xf_nf_ncode_q == xf_incode_q) ||
      (xf_nf_gap_q >= dft_gap(xf_nf_ncode_q, xf_incode_q));
  wire xf_settled = (xf_settle_q == {XF_SETTLE_W{1'b1}});
  wire xf_hold = xf_ib_first && !(xf_settled && xf_idft_clear && xf_dft_clear);
  assign xf_ib_take = xf_ib_valid && dm_i_ready && !xf_size_change && !xf_hold;
  wire xf_frame_out = xf_ib_take && xf_ib_first && xf_ib_nf;
  wire xf_frame_back = xf_xb_wr_en && xf_xb_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_incode_q <= BZ_N256;
      xf_pend_q  <= {XF_PEND_W{1'b0}};
      xf_settle_q <= {XF_SETTLE_W{1'b1}};
    end else begin
      if (xf_size_change) begin
        xf_incode_q <= xf_ib_ncode;
        xf_settle_q <= {XF_SETTLE_W{1'b0}};
      end else if (!xf_settled) begin
        xf_settle_q <= xf_settle_q + 1'b1;
      end
      xf_pend_q <= xf_pend_q + {{(XF_PEND_W - 1) {1'b0}}, xf_frame_out} -
          {{(XF_PEND_W - 1) {1'b0}}, xf_frame_back};
    end
  end

  // Enabled cycles since the last input of any frame and of a non-final one,
  // counted up to the cycle of the next input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_prev_ncode_q <= BZ_N256;
      xf_gap_q <= {XF_GAP_W{1'b1}};
      xf_nf_ncode_q <= BZ_N256;
      xf_nf_gap_q <= {XF_GAP_W{1'b1}};
    end else begin
      if (xf_ib_take) begin
        xf_prev_ncode_q <= xf_ib_ncode;
        xf_gap_q <= {{(XF_GAP_W - 1) {1'b0}}, 1'b1};
      end else if (dm_i_ready && (xf_gap_q != {XF_GAP_W{1'b1}})) begin
        xf_gap_q <= xf_gap_q + 1'b1;
      end
      if (xf_ib_take && xf_ib_nf) begin
        xf_nf_ncode_q <= xf_ib_ncode;
        xf_nf_gap_q <= {{(XF_GAP_W - 1) {1'b0}}, 1'b1};
      end else if (dm_i_ready && (xf_nf_gap_q != {XF_GAP_W{1'b1}})) begin
        xf_nf_gap_q <= xf_nf_gap_q + 1'b1;
      end
    end
  end

  bz_xf_pipe #(
      .INVERSE(1)
  ) u_idft (
      .clk              (clk),
      .rst_n            (rst_n),
      .xf_pipe_enable   (dm_i_ready),
      .xf_pipe_ncode    (xf_incode_q),
      .xf_pipe_in_valid (xf_ib_take),
      .xf_pipe_in_data  (xf_ib_data),
      .xf_pipe_in_pt    (xf_ib_pt),
      .xf_pipe_in_first (xf_ib_first),
      .xf_pipe_out_valid(xf_idft_out_valid),
      .xf_pipe_out_data (xf_idft_out_data),
      .xf_pipe_out_pt   (xf_idft_out_pt),
      .xf_pipe_out_first(xf_idft_out_first)
  );

  // IDFT output register, time n major and user pair c minor
  wire [XF_POS_W-1:0] xf_ipos = xf_idft_out_first ? {XF_POS_W{1'b0}} : xf_ipos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_ipos_q <= {XF_POS_W{1'b0}};
      xf_i_valid <= 1'b0;
      xf_i_n <= {BZ_LOG2NMAX{1'b0}};
      xf_i_c <= 2'd0;
      xf_i_pt <= {BZ_PT_W{1'b0}};
      xf_i_first <= 1'b0;
      xf_i_last <= 1'b0;
    end else if (dm_i_ready) begin
      if (xf_idft_out_valid) begin
        xf_ipos_q <= xf_ipos + 1'b1;
      end
      xf_i_valid <= xf_idft_out_valid;
      xf_i_n <= xf_ipos[XF_POS_W-1:2];
      xf_i_c <= xf_ipos[1:0];
      xf_i_pt <= xf_idft_out_pt;
      xf_i_first <= xf_idft_out_valid && (xf_ipos == {XF_POS_W{1'b0}});
      xf_i_last <= xf_idft_out_valid && (xf_ipos == last_pos(xf_idft_out_pt[BZ_PT_NCODE_LSB+:2]));
    end
  end

  always @(posedge clk) begin
    if (dm_i_ready && xf_idft_out_valid) begin
      xf_i_data <= xf_idft_out_data;
    end
  end

  // DFT input register. The first stage takes a new N with the first sample,
  // as it cannot wait for it.
  wire [1:0] xf_dncode = (dm_d_valid && dm_d_first) ? dm_d_pt[BZ_PT_NCODE_LSB+:2] : xf_dncode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_dncode_q <= BZ_N256;
      xf_d_valid_q <= 1'b0;
      xf_d_pt_q <= {BZ_PT_W{1'b0}};
      xf_d_first_q <= 1'b0;
    end else begin
      xf_dncode_q <= xf_dncode;
      xf_d_valid_q <= dm_d_valid;
      xf_d_pt_q <= dm_d_pt;
      xf_d_first_q <= dm_d_valid && dm_d_first;
    end
  end

  always @(posedge clk) begin
    if (dm_d_valid) begin
      xf_d_data_q <= dm_d_data;
    end
  end

  bz_xf_pipe #(
      .INVERSE(0)
  ) u_dft (
      .clk              (clk),
      .rst_n            (rst_n),
      .xf_pipe_enable   (1'b1),
      .xf_pipe_ncode    (xf_dncode),
      .xf_pipe_in_valid (xf_d_valid_q),
      .xf_pipe_in_data  (xf_d_data_q),
      .xf_pipe_in_pt    (xf_d_pt_q),
      .xf_pipe_in_first (xf_d_first_q),
      .xf_pipe_out_valid(xf_dft_out_valid),
      .xf_pipe_out_data (xf_dft_out_data),
      .xf_pipe_out_pt   (xf_dft_out_pt),
      .xf_pipe_out_first(xf_dft_out_first)
  );

  // Gather four user pairs into one subcarrier, written at k = bitrev(p)
  wire [XF_POS_W-1:0] xf_dpos = xf_dft_out_first ? {XF_POS_W{1'b0}} : xf_dpos_q;
  wire [BZ_LOG2NMAX-1:0] xf_dp = xf_dpos[XF_POS_W-1:2];
  wire [1:0] xf_dout_ncode = xf_dft_out_pt[BZ_PT_NCODE_LSB+:2];
  reg [BZ_LOG2NMAX-1:0] xf_dk;
  integer bit_idx;
  always @(*) begin
    xf_dk = {BZ_LOG2NMAX{1'b0}};
    for (bit_idx = 0; bit_idx < BZ_LOG2NMAX; bit_idx = bit_idx + 1) begin
      xf_dk[bit_idx] = xf_dp[BZ_LOG2NMAX-1-bit_idx];
    end
    if (xf_dout_ncode == BZ_N64) begin
      xf_dk = xf_dk >> 2;
    end else if (xf_dout_ncode == BZ_N128) begin
      xf_dk = xf_dk >> 1;
    end
  end
  wire xf_dword_done = xf_dft_out_valid && (xf_dpos[1:0] == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_dpos_q   <= {XF_POS_W{1'b0}};
      xf_xb_wr_en <= 1'b0;
      xf_xb_hdl   <= {BZ_HDL_W{1'b0}};
      xf_xb_addr  <= {BZ_LOG2NMAX{1'b0}};
      xf_xb_last  <= 1'b0;
    end else begin
      if (xf_dft_out_valid) begin
        xf_dpos_q <= xf_dpos + 1'b1;
      end
      xf_xb_wr_en <= xf_dword_done;
      if (xf_dword_done) begin
        xf_xb_hdl  <= xf_dft_out_pt[BZ_PT_HDL_LSB+:BZ_HDL_W];
        xf_xb_addr <= xf_dk;
        xf_xb_last <= (xf_dpos == last_pos(xf_dout_ncode));
      end
    end
  end

  always @(posedge clk) begin
    if (xf_dft_out_valid) begin
      xf_acc_q <= {xf_dft_out_data, xf_acc_q[BZ_Z_W-XF_SAMPLE_W-1:XF_SAMPLE_W]};
    end
    if (xf_dword_done) begin
      xf_xb_wr_data <= {xf_dft_out_data, xf_acc_q};
    end
  end

endmodule
