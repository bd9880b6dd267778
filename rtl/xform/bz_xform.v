// Transform engine: IDFT of the solver's corrections, DFT of the soft symbols.
// Both directions run all frames at one N. The DFT cannot hold back its input,
// so when a frame of another N reaches the IDFT input we hold it there until
// the IDFT is empty and every non-final frame has come back through the DFT,
// and only then switch the stage configuration.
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

  reg [1:0] xf_ncode_q;
  reg [XF_PEND_W-1:0] xf_pend_q;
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
  wire xf_idft_busy;
  wire xf_dft_out_valid;
  wire [XF_SAMPLE_W-1:0] xf_dft_out_data;
  // Only the handle is needed at the write port
  // verilator lint_off UNUSEDSIGNAL
  wire [BZ_PT_W-1:0] xf_dft_out_pt;
  // verilator lint_on UNUSEDSIGNAL
  wire xf_dft_out_first;
  wire xf_dft_busy;

  // Frame size per N code
  wire [XF_POS_W-1:0] xf_last_pos = (xf_ncode_q == BZ_N64) ? 10'd255 :
      (xf_ncode_q == BZ_N128) ? 10'd511 : 10'd1023;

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

  // N changes wait for both directions to drain
  wire [1:0] xf_ib_ncode = xf_ib_pt[BZ_PT_NCODE_LSB+:2];
  wire xf_size_change = xf_ib_valid && xf_ib_first && (xf_ib_ncode != xf_ncode_q);
  wire xf_drained = !xf_idft_busy && !xf_i_valid && !xf_dft_busy && (xf_pend_q == {XF_PEND_W{1'b0}});
  assign xf_ib_take = xf_ib_valid && dm_i_ready && !xf_size_change;
  wire xf_frame_out = xf_ib_take && xf_ib_first && !xf_ib_pt[BZ_PT_FINAL_BIT];
  wire xf_frame_back = xf_xb_wr_en && xf_xb_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_ncode_q <= BZ_N256;
      xf_pend_q  <= {XF_PEND_W{1'b0}};
    end else begin
      if (xf_size_change && xf_drained) begin
        xf_ncode_q <= xf_ib_ncode;
      end
      xf_pend_q <= xf_pend_q + {{(XF_PEND_W - 1) {1'b0}}, xf_frame_out} -
          {{(XF_PEND_W - 1) {1'b0}}, xf_frame_back};
    end
  end

  bz_xf_pipe #(
      .INVERSE(1)
  ) u_idft (
      .clk              (clk),
      .rst_n            (rst_n),
      .xf_pipe_enable   (dm_i_ready),
      .xf_pipe_ncode    (xf_ncode_q),
      .xf_pipe_in_valid (xf_ib_take),
      .xf_pipe_in_data  (xf_ib_data),
      .xf_pipe_in_pt    (xf_ib_pt),
      .xf_pipe_in_first (xf_ib_first),
      .xf_pipe_out_valid(xf_idft_out_valid),
      .xf_pipe_out_data (xf_idft_out_data),
      .xf_pipe_out_pt   (xf_idft_out_pt),
      .xf_pipe_out_first(xf_idft_out_first),
      .xf_pipe_busy     (xf_idft_busy)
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
      xf_i_last <= xf_idft_out_valid && (xf_ipos == xf_last_pos);
    end
  end

  always @(posedge clk) begin
    if (dm_i_ready && xf_idft_out_valid) begin
      xf_i_data <= xf_idft_out_data;
    end
  end

  // DFT input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_d_valid_q <= 1'b0;
      xf_d_pt_q <= {BZ_PT_W{1'b0}};
      xf_d_first_q <= 1'b0;
    end else begin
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
      .xf_pipe_ncode    (xf_ncode_q),
      .xf_pipe_in_valid (xf_d_valid_q),
      .xf_pipe_in_data  (xf_d_data_q),
      .xf_pipe_in_pt    (xf_d_pt_q),
      .xf_pipe_in_first (xf_d_first_q),
      .xf_pipe_out_valid(xf_dft_out_valid),
      .xf_pipe_out_data (xf_dft_out_data),
      .xf_pipe_out_pt   (xf_dft_out_pt),
      .xf_pipe_out_first(xf_dft_out_first),
      .xf_pipe_busy     (xf_dft_busy)
  );

  // Gather four user pairs into one subcarrier, written at k = bitrev(p)
  wire [XF_POS_W-1:0] xf_dpos = xf_dft_out_first ? {XF_POS_W{1'b0}} : xf_dpos_q;
  wire [BZ_LOG2NMAX-1:0] xf_dp = xf_dpos[XF_POS_W-1:2];
  reg [BZ_LOG2NMAX-1:0] xf_dk;
  integer bit_idx;
  always @(*) begin
    xf_dk = {BZ_LOG2NMAX{1'b0}};
    for (bit_idx = 0; bit_idx < BZ_LOG2NMAX; bit_idx = bit_idx + 1) begin
      xf_dk[bit_idx] = xf_dp[BZ_LOG2NMAX-1-bit_idx];
    end
    if (xf_ncode_q == BZ_N64) begin
      xf_dk = xf_dk >> 2;
    end else if (xf_ncode_q == BZ_N128) begin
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
        xf_xb_last <= (xf_dpos == xf_last_pos);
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
