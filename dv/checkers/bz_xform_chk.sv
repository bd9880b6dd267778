// Assertions on the transform engine's streams, input buffer and delay lines
module bz_xform_chk (
    clk,
    rst_n,
    sol_e_valid,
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
    dm_d_n,
    dm_d_c,
    dm_d_pt,
    dm_d_first,
    dm_d_last,
    xf_xb_wr_en,
    xf_xb_hdl,
    xf_xb_addr,
    xf_xb_last,
    xf_ib_count,
    xf_ib_read,
    ib_take,
    ib_first,
    ib_pt,
    incode,
    dncode,
    settled,
    pend,
    size_change,
    hold
);

  `include "bz_defs.vh"
  `include "bz_xf.vh"

  input logic clk;
  input logic rst_n;
  input logic sol_e_valid;
  input logic [BZ_PT_W-1:0] sol_e_pt;
  input logic sol_e_first;
  input logic sol_e_last;
  input logic xf_idft_pop;
  input logic xf_i_valid;
  input logic dm_i_ready;
  input logic [XF_SAMPLE_W-1:0] xf_i_data;
  input logic [BZ_LOG2NMAX-1:0] xf_i_n;
  input logic [1:0] xf_i_c;
  input logic [BZ_PT_W-1:0] xf_i_pt;
  input logic xf_i_first;
  input logic xf_i_last;
  input logic dm_d_valid;
  input logic [BZ_LOG2NMAX-1:0] dm_d_n;
  input logic [1:0] dm_d_c;
  input logic [BZ_PT_W-1:0] dm_d_pt;
  input logic dm_d_first;
  input logic dm_d_last;
  input logic xf_xb_wr_en;
  input logic [BZ_HDL_W-1:0] xf_xb_hdl;
  input logic [BZ_LOG2NMAX-1:0] xf_xb_addr;
  input logic xf_xb_last;
  input logic [6:0] xf_ib_count;
  input logic xf_ib_read;
  input logic ib_take;
  input logic ib_first;
  input logic [BZ_PT_W-1:0] ib_pt;
  input logic [1:0] incode;
  input logic [1:0] dncode;
  input logic settled;
  input logic [XF_PEND_W-1:0] pend;
  input logic size_change;
  input logic hold;

  localparam logic [6:0] FIFO_DEPTH = 7'(BZ_IDFT_FIFO_DEPTH);

  function automatic logic [9:0] frame_last(logic [1:0] code);
    return (code == BZ_N64) ? 10'd255 : (code == BZ_N128) ? 10'd511 : 10'd1023;
  endfunction

  // Solver framing: first and last subcarrier by count
  logic [8:0] sol_count;
  logic [9:0] dm_pos;
  logic [9:0] dm_expected;
  logic [1:0] sol_ncode;
  assign sol_ncode = sol_e_pt[BZ_PT_NCODE_LSB+:2];
  assign dm_expected = dm_d_first ? 10'd0 : dm_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_count <= '0;
      dm_pos <= '0;
    end else begin
      if (sol_e_valid) sol_count <= sol_e_last ? 9'd0 : (sol_e_first ? 9'd1 : sol_count + 9'd1);
      if (dm_d_valid) dm_pos <= dm_d_last ? 10'd0 : dm_expected + 10'd1;
    end
  end

  // Input buffer
  a_ibuf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) sol_e_valid |-> xf_ib_count < FIFO_DEPTH);

  a_ibuf_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) xf_ib_read |-> xf_ib_count != 7'd0);

  a_ibuf_pop :
  assert property (@(posedge clk) disable iff (!rst_n) xf_ib_read |=> xf_idft_pop);

  a_ibuf_pop_read :
  assert property (@(posedge clk) disable iff (!rst_n) !xf_ib_read |=> !xf_idft_pop);

  a_ibuf_count :
  assert property (@(posedge clk) disable iff (!rst_n) xf_ib_count <= FIFO_DEPTH);

  a_sol_first :
  assert property (@(posedge clk) disable iff (!rst_n) sol_e_valid |-> sol_e_first == (sol_count == 9'd0));

  a_sol_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sol_e_valid |-> sol_e_last == ((sol_e_first ? 10'd0 : {1'b0, sol_count}) == frame_last(sol_ncode) >> 2));

  // IDFT output holds while stalled, and its indices agree with its flags
  a_i_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_i_valid && !dm_i_ready |=> xf_i_valid && $stable({xf_i_data, xf_i_n, xf_i_c, xf_i_pt, xf_i_first, xf_i_last}));

  a_i_first :
  assert property (@(posedge clk) disable iff (!rst_n) xf_i_valid && xf_i_first |-> xf_i_n == '0 && xf_i_c == 2'd0);

  a_i_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_i_valid && xf_i_last |-> {xf_i_n, xf_i_c} == frame_last(xf_i_pt[BZ_PT_NCODE_LSB+:2]));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({xf_i_valid, xf_idft_pop, xf_xb_wr_en}));

  a_i_known :
  assert property (@(posedge clk) disable iff (!rst_n) xf_i_valid |-> !$isunknown({xf_i_data, xf_i_pt}));

  // DFT input comes in order, at the N the engine runs
  a_d_order :
  assert property (@(posedge clk) disable iff (!rst_n) dm_d_valid |-> {dm_d_n, dm_d_c} == dm_expected);

  a_d_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_d_valid |-> dm_d_last == (dm_expected == frame_last(dm_d_pt[BZ_PT_NCODE_LSB+:2])));

  a_d_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_d_valid && !dm_d_first |-> dm_d_pt[BZ_PT_NCODE_LSB+:2] == dncode);

  a_d_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dm_d_valid && dm_d_first |-> pend != '0);

  // DFT output: one subcarrier per 4 cycles at most
  a_xb_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) xf_xb_wr_en |=> !xf_xb_wr_en [* 3]);

  a_xb_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_xb_wr_en |-> !$isunknown({xf_xb_hdl, xf_xb_addr, xf_xb_last}));

  // Frames between the IDFT input and the DFT write-back
  a_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pend < XF_PEND_W'(8));

  a_pend_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) xf_xb_wr_en && xf_xb_last |-> pend != '0);

  // A frame enters the IDFT at the N set at its input, and only after the
  // change has settled
  a_take_size :
  assert property (@(posedge clk) disable iff (!rst_n) ib_take |-> ib_pt[BZ_PT_NCODE_LSB+:2] == incode);

  a_take_settled :
  assert property (@(posedge clk) disable iff (!rst_n) ib_take && ib_first |-> settled);

  a_size_once :
  assert property (@(posedge clk) disable iff (!rst_n) size_change |=> !size_change);

  // A held frame must get in
  a_size_progress :
  assert property (@(posedge clk) disable iff (!rst_n) size_change |-> ##[0:20000] !hold);

endmodule

// Assertions on one elastic butterfly stage
module bz_xf_sdf_chk (
    clk,
    rst_n,
    enable,
    bypass,
    in_valid,
    second_half,
    half_offset,
    pop,
    pend,
    occ
);

  parameter integer ADDR_W = 9;

  input logic clk;
  input logic rst_n;
  input logic enable;
  input logic bypass;
  input logic in_valid;
  input logic second_half;
  input logic [9:0] half_offset;
  input logic pop;
  input logic [ADDR_W:0] pend;
  input logic [ADDR_W:0] occ;

  localparam logic [ADDR_W:0] DEPTH = (ADDR_W + 1)'(1 << ADDR_W);

  // A block's second half never meets undrained differences of the block
  // before: the only pending differences are its own
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && in_valid && !bypass && second_half |-> 10'(pend) == half_offset);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occ <= DEPTH && pend <= occ);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) enable && pop |-> occ != '0);

  a_bypass_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> occ == '0);

endmodule

// A stage changes N only while empty, and every sample entering a stage
// carries the stage's N, so no frame enters a stage that still holds a frame
// of another N
module bz_xf_pipe_chk (
    clk,
    rst_n,
    stage_ncode,
    post_ncode,
    stage_busy,
    post_busy,
    stage_in_valid,
    stage_in_ncode,
    post_in_valid,
    post_in_ncode
);

  parameter integer NSTAGE = 8;

  input logic clk;
  input logic rst_n;
  input logic [2*NSTAGE-1:0] stage_ncode;
  input logic [NSTAGE-1:0] post_ncode;
  input logic [NSTAGE-1:0] stage_busy;
  input logic [NSTAGE/2-1:0] post_busy;
  input logic [NSTAGE-1:0] stage_in_valid;
  input logic [2*NSTAGE-1:0] stage_in_ncode;
  input logic [NSTAGE/2-1:0] post_in_valid;
  input logic [NSTAGE-1:0] post_in_ncode;

  genvar k;
  generate
    for (k = 0; k < NSTAGE; k++) begin : g_stage
      a_stage_enter :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_in_valid[k] |-> stage_in_ncode[2*k+:2] == stage_ncode[2*k+:2]);

      a_stage_change :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_busy[k] |=> $stable(stage_ncode[2*k+:2]));
    end
    for (k = 0; k < NSTAGE / 2; k++) begin : g_post
      a_post_enter :
      assert property (@(posedge clk) disable iff (!rst_n)
          post_in_valid[k] |-> post_in_ncode[2*k+:2] == post_ncode[2*k+:2]);

      a_post_change :
      assert property (@(posedge clk) disable iff (!rst_n)
          post_busy[k] |=> $stable(post_ncode[2*k+:2]));
    end
  endgenerate

endmodule

// The table address of a frame's first sample is 0 without a case of its own
module bz_xf_post_chk (
    clk,
    rst_n,
    enable,
    live,
    tw,
    first,
    addr
);

  input logic clk;
  input logic rst_n;
  input logic enable;
  input logic live;
  input logic tw;
  input logic first;
  input logic [7:0] addr;

  a_first_addr :
  assert property (@(posedge clk) disable iff (!rst_n) enable && live && tw && first |-> addr == 8'd0);

endmodule

bind bz_xform bz_xform_chk u_bz_xform_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sol_e_valid(sol_e_valid),
    .sol_e_pt(sol_e_pt),
    .sol_e_first(sol_e_first),
    .sol_e_last(sol_e_last),
    .xf_idft_pop(xf_idft_pop),
    .xf_i_valid(xf_i_valid),
    .dm_i_ready(dm_i_ready),
    .xf_i_data(xf_i_data),
    .xf_i_n(xf_i_n),
    .xf_i_c(xf_i_c),
    .xf_i_pt(xf_i_pt),
    .xf_i_first(xf_i_first),
    .xf_i_last(xf_i_last),
    .dm_d_valid(dm_d_valid),
    .dm_d_n(dm_d_n),
    .dm_d_c(dm_d_c),
    .dm_d_pt(dm_d_pt),
    .dm_d_first(dm_d_first),
    .dm_d_last(dm_d_last),
    .xf_xb_wr_en(xf_xb_wr_en),
    .xf_xb_hdl(xf_xb_hdl),
    .xf_xb_addr(xf_xb_addr),
    .xf_xb_last(xf_xb_last),
    .xf_ib_count(u_ibuf.xf_ib_count_q),
    .xf_ib_read(u_ibuf.xf_ib_read),
    .ib_take(xf_ib_take),
    .ib_first(xf_ib_first),
    .ib_pt(xf_ib_pt),
    .incode(xf_incode_q),
    .dncode(xf_dncode_q),
    .settled(xf_settled),
    .pend(xf_pend_q),
    .size_change(xf_size_change),
    .hold(xf_hold)
);

bind bz_xf_pipe bz_xf_pipe_chk #(
    .NSTAGE(NSTAGE)
) u_bz_xf_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stage_ncode(xf_stage_ncode_q),
    .post_ncode(xf_post_ncode_q),
    .stage_busy(xf_stage_busy),
    .post_busy(xf_post_busy),
    .stage_in_valid(xf_node_valid[NSTAGE-1:0]),
    .stage_in_ncode({
      xf_node_pt[7][BZ_PT_NCODE_LSB+:2],
      xf_node_pt[6][BZ_PT_NCODE_LSB+:2],
      xf_node_pt[5][BZ_PT_NCODE_LSB+:2],
      xf_node_pt[4][BZ_PT_NCODE_LSB+:2],
      xf_node_pt[3][BZ_PT_NCODE_LSB+:2],
      xf_node_pt[2][BZ_PT_NCODE_LSB+:2],
      xf_node_pt[1][BZ_PT_NCODE_LSB+:2],
      xf_node_pt[0][BZ_PT_NCODE_LSB+:2]
    }),
    .post_in_valid(xf_mid_valid),
    .post_in_ncode({
      xf_mid_pt[3][BZ_PT_NCODE_LSB+:2],
      xf_mid_pt[2][BZ_PT_NCODE_LSB+:2],
      xf_mid_pt[1][BZ_PT_NCODE_LSB+:2],
      xf_mid_pt[0][BZ_PT_NCODE_LSB+:2]
    })
);

bind bz_xf_sdf bz_xf_sdf_chk #(
    .ADDR_W(ADDR_W)
) u_bz_xf_sdf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(xf_sdf_enable),
    .bypass(xf_sdf_cfg_bypass),
    .in_valid(xf_sdf_in_valid),
    .second_half(xf_sdf_phase_s0),
    .half_offset(xf_sdf_pos_s0 & (xf_sdf_half_pos - 10'd1)),
    .pop(xf_sdf_pop),
    .pend(xf_sdf_pend_q),
    .occ(xf_sdf_occ_q)
);

bind bz_xf_post bz_xf_post_chk u_bz_xf_post_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(xf_post_enable),
    .live(xf_post_in_live),
    .tw(xf_post_tw),
    .first(xf_post_in_first),
    .addr(xf_post_tw_addr_q)
);
