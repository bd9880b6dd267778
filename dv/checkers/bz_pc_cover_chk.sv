// Cover points of the precoder test plan, bound into the top
module bz_pc_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic ld_chn_err,
    input logic sym_err,
    input logic sym_skip,
    input logic [3:0] sym_skip_count,
    input logic [3:0] inv_clamp_count,
    input logic [4:0] ant_sat_count,
    input logic pow_stat_valid,
    input logic [34:0] pow_stat,
    input logic ctrl_stat_drop,
    input logic ctrl_commit_req,
    input logic pow_beta_busy,
    input logic ctrl_commit_held_q,
    input logic [2:0] beta_state_q,
    input logic beta_fail_q,
    input logic [1:0] ld_alloc,
    input logic [1:0] pow_beta_ready,
    input logic [2:0] ctl_desc_level,
    input logic m_ant_tvalid,
    input logic m_ant_tready,
    input logic m_ant_tlast,
    input logic [8:0] m_ant_tuser,
    input logic sym_u_valid,
    input logic ant_u_ready,
    input logic sym_u_release,
    input logic [1:0] sym_u_ncode,
    input logic [3:0] sym_u_tag
);

  `include "bz_pc_defs.vh"

  localparam logic [2:0] BetaCheck = 3'd6;

  logic [1:0] last_ncode_q;
  logic [3:0] last_tag_q;
  logic seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      last_ncode_q <= 2'd0;
      last_tag_q <= 4'd0;
    end else if (sym_u_valid && ant_u_ready && !sym_u_release) begin
      seen_q <= 1'b1;
      last_ncode_q <= sym_u_ncode;
      last_tag_q <= sym_u_tag;
    end
  end

  wire u_take = sym_u_valid && ant_u_ready && !sym_u_release;

  c_slot_erased_entry :
  cover property (@(posedge clk) disable iff (!rst_n) pow_stat_valid && pow_stat[PC_ST_ERASED_BIT]);
  c_slot_beta_entry :
  cover property (@(posedge clk) disable iff (!rst_n) pow_stat_valid && !pow_stat[PC_ST_ERASED_BIT]);
  c_chn_error :
  cover property (@(posedge clk) disable iff (!rst_n) ld_chn_err);
  c_sym_error :
  cover property (@(posedge clk) disable iff (!rst_n) sym_err);
  c_sym_skip_many :
  cover property (@(posedge clk) disable iff (!rst_n) sym_skip && sym_skip_count > 4'd1);
  c_out_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) ant_sat_count != 0);
  c_status_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_stat_drop);
  c_commit_in_step :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_commit_req && pow_beta_busy);
  c_commit_held_release :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_commit_held_q && !pow_beta_busy);
  c_beta_step_down :
  cover property (@(posedge clk) disable iff (!rst_n) beta_state_q == BetaCheck ##1
      beta_fail_q);
  c_both_pairs_prepared :
  cover property (@(posedge clk) disable iff (!rst_n) pow_beta_ready == 2'b11);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_desc_level == 3'd4);
  c_erased_block_beat :
  cover property (@(posedge clk) disable iff (!rst_n) m_ant_tvalid && m_ant_tready &&
      m_ant_tuser[PC_ANT_ERASED_BIT] && !m_ant_tlast);
  c_n_grows :
  cover property (@(posedge clk) disable iff (!rst_n) u_take && seen_q && sym_u_ncode > last_ncode_q);
  c_n_shrinks :
  cover property (@(posedge clk) disable iff (!rst_n) u_take && seen_q && sym_u_ncode < last_ncode_q);
  c_tag_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) u_take && seen_q && last_tag_q == 4'd15 &&
      sym_u_tag == 4'd0);

endmodule

bind bz_pc_top bz_pc_cover_chk u_pc_cover_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ld_chn_err(ld_chn_err),
    .sym_err(sym_err),
    .sym_skip(sym_skip),
    .sym_skip_count(sym_skip_count),
    .inv_clamp_count(inv_clamp_count),
    .ant_sat_count(ant_sat_count),
    .pow_stat_valid(pow_stat_valid),
    .pow_stat(pow_stat),
    .ctrl_stat_drop(u_ctrl.ctrl_stat_drop),
    .ctrl_commit_req(u_ctrl.ctrl_commit_req),
    .pow_beta_busy(pow_beta_busy),
    .ctrl_commit_held_q(u_ctrl.ctrl_commit_held_q),
    .beta_state_q(u_pow.u_beta.beta_state_q),
    .beta_fail_q(u_pow.u_beta.beta_fail_q),
    .ld_alloc(ld_alloc),
    .pow_beta_ready(pow_beta_ready),
    .ctl_desc_level(ctl_desc_level),
    .m_ant_tvalid(m_ant_tvalid),
    .m_ant_tready(m_ant_tready),
    .m_ant_tlast(m_ant_tlast),
    .m_ant_tuser(m_ant_tuser),
    .sym_u_valid(sym_u_valid),
    .ant_u_ready(ant_u_ready),
    .sym_u_release(sym_u_release),
    .sym_u_ncode(sym_u_ncode),
    .sym_u_tag(sym_u_tag)
);
