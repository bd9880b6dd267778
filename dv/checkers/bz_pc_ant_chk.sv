// Assertions on the precoder's antennas unit: records in, H plane reads,
// output FIFO credit, antenna stream and pair releases
module bz_pc_ant_chk (
    clk,
    rst_n,
    sym_u_valid,
    ant_u_ready,
    sym_u_release,
    sym_u_zero,
    ant_h_req,
    ant_h_pair,
    m_ant_tvalid,
    m_ant_tready,
    m_ant_tdata,
    m_ant_tuser,
    m_ant_tlast,
    ant_sat_count,
    ant_block_done,
    ant_use_done,
    beat,
    rec_valid,
    rec_zero,
    rec_pair,
    rec_release,
    credit,
    in_flight,
    fifo_push,
    fifo_ready,
    ctl_ready,
    ctl_valid
);

  `include "bz_pc_defs.vh"

  localparam integer CREDIT_MAX = 16;

  input logic clk;
  input logic rst_n;
  input logic sym_u_valid;
  input logic ant_u_ready;
  input logic sym_u_release;
  input logic sym_u_zero;
  input logic ant_h_req;
  input logic ant_h_pair;
  input logic m_ant_tvalid;
  input logic m_ant_tready;
  input logic [PC_AXIS_W-1:0] m_ant_tdata;
  input logic [PC_ANT_TUSER_W-1:0] m_ant_tuser;
  input logic m_ant_tlast;
  input logic [4:0] ant_sat_count;
  input logic ant_block_done;
  input logic [PC_NPAIR-1:0] ant_use_done;
  input logic beat;
  input logic rec_valid;
  input logic rec_zero;
  input logic rec_pair;
  input logic rec_release;
  input logic [4:0] credit;
  input logic in_flight;
  input logic fifo_push;
  input logic fifo_ready;
  input logic ctl_ready;
  input logic ctl_valid;

  logic [2:0] out_pos_q;
  logic h_pair_q;
  logic h_seen_q;

  // Output beat position within its subcarrier, and the pair of the last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos_q <= '0;
      h_seen_q  <= 1'b0;
      h_pair_q  <= 1'b0;
    end else begin
      if (m_ant_tvalid && m_ant_tready) begin
        out_pos_q <= out_pos_q + 1'b1;
      end
      if (ant_h_req) begin
        h_seen_q <= 1'b1;
        h_pair_q <= ant_h_pair;
      end
      if (|ant_use_done) begin
        h_seen_q <= 1'b0;
      end
    end
  end

  // Antenna stream
  // Unknown is allowed before the first edge of a reset that starts at time 0
  a_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> m_ant_tvalid !== 1'b1);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ant_tvalid && !m_ant_tready |=> m_ant_tvalid &&
      $stable(
      {m_ant_tdata, m_ant_tuser, m_ant_tlast}
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_ant_tvalid |-> !$isunknown(
      {m_ant_tdata, m_ant_tuser, m_ant_tlast}
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_ant_tvalid, ant_u_ready, ant_h_req, ant_sat_count, ant_block_done, ant_use_done}
  ));

  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ant_tvalid && m_ant_tlast |-> out_pos_q == 3'd7);

  a_block_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ant_tvalid && m_ant_tready && m_ant_tlast |=> ant_block_done);

  // Output FIFOs on credit: no push when full, data and control together
  a_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_MAX);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_ready && ctl_ready);

  a_fifos_together :
  assert property (@(posedge clk) disable iff (!rst_n) m_ant_tvalid == ctl_valid);

  a_beat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> credit < CREDIT_MAX);

  // Records: a marker carries no beats, zero beats read nothing
  a_u_hold :
  assert property (@(posedge clk) disable iff (!rst_n) sym_u_valid && !ant_u_ready |=> sym_u_valid);

  a_marker_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> rec_valid && !rec_release);

  a_zero_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) beat && rec_zero |=> !ant_h_req);

  a_read_pair :
  assert property (@(posedge clk) disable iff (!rst_n) beat && !rec_zero |=> ant_h_req && ant_h_pair == $past(
      rec_pair
  ));

  // A pair is released with nothing of its slot in flight, once, and only
  // after a marker; reads of a pair never straddle its release
  a_release_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ant_use_done |-> credit == '0 && !in_flight && !m_ant_tvalid);

  a_release_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ant_use_done));

  a_release_marker :
  assert property (@(posedge clk) disable iff (!rst_n) |ant_use_done |-> $past(
      rec_valid && rec_release && credit == '0
  ));

  a_reads_one_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_h_req && h_seen_q |-> ant_h_pair == h_pair_q);

  // Saturation counts at most the 16 parts of a beat
  a_sat_amount :
  assert property (@(posedge clk) disable iff (!rst_n) ant_sat_count <= 5'd16);

endmodule

bind bz_pc_ant bz_pc_ant_chk u_bz_pc_ant_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sym_u_valid(sym_u_valid),
    .ant_u_ready(ant_u_ready),
    .sym_u_release(sym_u_release),
    .sym_u_zero(sym_u_zero),
    .ant_h_req(ant_h_req),
    .ant_h_pair(ant_h_pair),
    .m_ant_tvalid(m_ant_tvalid),
    .m_ant_tready(m_ant_tready),
    .m_ant_tdata(m_ant_tdata),
    .m_ant_tuser(m_ant_tuser),
    .m_ant_tlast(m_ant_tlast),
    .ant_sat_count(ant_sat_count),
    .ant_block_done(ant_block_done),
    .ant_use_done(ant_use_done),
    .beat(ant_beat),
    .rec_valid(ant_rec_valid_q),
    .rec_zero(ant_rec_zero_q),
    .rec_pair(ant_rec_pair_q),
    .rec_release(ant_rec_rel_q),
    .credit(ant_cnt_q),
    .in_flight(|ant_bv_q),
    .fifo_push(ant_bv_q[ANT_LAT-1]),
    .fifo_ready(ant_out_ready),
    .ctl_ready(ant_ctl_ready),
    .ctl_valid(ant_ctl_valid)
);
