// Test plan cover points of the estimator that its port checker does not count

module bz_ce_cover_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         s_pil_tvalid,
    input logic         s_pil_tready,
    input logic         m_chn_tvalid,
    input logic         m_chn_tready,
    input logic [  3:0] m_chn_tuser,
    input logic         m_chn_tlast
);

  `include "bz_ce_regs.vh"

  localparam int QueueDepth = 4;
  localparam int StatusDepth = 4;
  localparam int HeldCycles = 1024;
  localparam int BeatsPerSubcarrier = 64;
  localparam int PacketBeats64 = 64 * BeatsPerSubcarrier;
  localparam int PacketBeats128 = 128 * BeatsPerSubcarrier;
  localparam int PacketBeats256 = 256 * BeatsPerSubcarrier;
  localparam logic [3:0] LastTag = 4'd15;
  localparam logic [31:0] CounterMax = 32'h0000_FFFF;

  // APB accesses
  wire apb_done = psel && penable && pready;
  wire apb_read = apb_done && !pwrite;
  wire push_accepted = apb_done && pwrite && paddr == CE_R_DESC_PUSH && !pslverr;

  wire counter_read = apb_read && !pslverr &&
      (paddr == CE_R_ERR_DESC || paddr == CE_R_ERR_PIL || paddr == CE_R_SLOTS_DONE ||
       (paddr >= CE_R_EST_SAT0 && paddr <= CE_R_EST_SAT0 + 12'h01C));

  // Staged descriptor fields, which reset to 0 and keep their value after a push
  logic [1:0] staged_ncode;
  logic [5:0] staged_len;
  logic [2:0] staged_m;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_ncode <= '0;
      staged_len   <= '0;
      staged_m     <= '0;
    end else if (apb_done && pwrite && !pslverr) begin
      if (paddr == CE_R_DESC_SIZE) staged_ncode <= pwdata[CE_F_SIZE_NCODE_LSB+:2];
      if (paddr == CE_R_DESC_WIN) begin
        staged_len <= pwdata[CE_F_WIN_L_LSB+:6];
        staged_m   <= pwdata[CE_F_WIN_M_LSB+:3];
      end
    end
  end

  // Largest L is 3N/16 and largest L + 2^m is N/4, both 12 and 16 at N = 64
  wire [8:0] len_max = 9'd12 << staged_ncode;
  wire [8:0] window_max = 9'd16 << staged_ncode;
  wire [8:0] window = 9'(staged_len) + (9'd1 << staged_m);

  // Channel packets, their length and the tag of the previous one
  logic chn_beat;
  int chn_beats;
  logic [3:0] prev_tag;
  logic prev_tag_valid;

  assign chn_beat = m_chn_tvalid && m_chn_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chn_beats <= 0;
      prev_tag <= '0;
      prev_tag_valid <= 1'b0;
    end else if (chn_beat) begin
      chn_beats <= m_chn_tlast ? 0 : chn_beats + 1;
      if (m_chn_tlast) begin
        prev_tag <= m_chn_tuser;
        prev_tag_valid <= 1'b1;
      end
    end
  end

  wire [31:0] packet_beats = chn_beats + 1;
  wire packet_end = chn_beat && m_chn_tlast;

  // Cycles the sink has held a channel beat without a break
  int held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 0;
    else if (m_chn_tvalid && !m_chn_tready) held <= held < HeldCycles ? held + 1 : held;
    else held <= 0;
  end

  // Buffers full
  c_queue_full :
  cover property (@(posedge clk) apb_read && paddr == CE_R_QUEUE &&
    prdata[CE_F_QUEUE_FULL_BIT] && prdata[CE_F_QUEUE_LEVEL_LSB+:3] == 3'(QueueDepth));
  c_status_full :
  cover property (@(posedge clk) apb_read && paddr == CE_R_STATUS &&
    prdata[CE_F_STAT_VALID_BIT] && prdata[CE_F_STAT_LEVEL_LSB+:3] == 3'(StatusDepth));

  // Sink held while pilots still go in
  c_held_sink_pilot :
  cover property (@(posedge clk) disable iff (!rst_n)
    held == HeldCycles && s_pil_tvalid && s_pil_tready);

  // Counters and tags at their limits
  c_counter_max :
  cover property (@(posedge clk) counter_read && prdata == CounterMax);
  c_tag_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    packet_end && prev_tag_valid && prev_tag == LastTag && m_chn_tuser == 4'd0);

  // Every N, by the length of a full channel packet
  c_packet_n64 :
  cover property (@(posedge clk) disable iff (!rst_n) packet_end && packet_beats == PacketBeats64);
  c_packet_n128 :
  cover property (@(posedge clk) disable iff (!rst_n) packet_end && packet_beats == PacketBeats128);
  c_packet_n256 :
  cover property (@(posedge clk) disable iff (!rst_n) packet_end && packet_beats == PacketBeats256);

  // Accepted descriptors at the limits of L and L + Q
  c_push_len_min :
  cover property (@(posedge clk) push_accepted && staged_len == 6'd1);
  c_push_len_max :
  cover property (@(posedge clk) push_accepted && 9'(staged_len) == len_max);
  c_push_window_max :
  cover property (@(posedge clk) push_accepted && window == window_max);

endmodule

bind bz_ce_top bz_ce_cover_chk u_ce_cover_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .s_pil_tvalid(s_pil_tvalid),
    .s_pil_tready(s_pil_tready),
    .m_chn_tvalid(m_chn_tvalid),
    .m_chn_tready(m_chn_tready),
    .m_chn_tuser (m_chn_tuser),
    .m_chn_tlast (m_chn_tlast)
);
