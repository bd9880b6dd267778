// Port monitor: beat counts, watchdog, antenna backpressure and block latency
`timescale 1ns / 1ps

module bz_tb_monitor (
    input logic       clk,
    input logic       rst_n,
    input logic       ant_tvalid,
    input logic       ant_tready,
    input logic [7:0] ant_tuser,
    input logic       ant_tlast,
    input logic       chn_tvalid,
    input logic       chn_tready,
    input logic       llr_tvalid,
    input logic       llr_tready,
    input logic [8:0] llr_tuser
);

  int watchdog_limit = 200000;
  bit watchdog_armed = 0;
  bit watchdog_fired = 0;

  int cycle = 0;
  int idle_cycles = 0;
  int ant_beats = 0;
  int chn_beats = 0;
  int llr_beats = 0;
  int ant_stall = 0;
  int ant_stall_running = 0;
  int first_ant_cycle = -1;

  // antenna stall episodes after the first beat, the first few printed
  localparam int StallEpisodesShown = 20;
  int stall_start = -1;
  int stall_chn_held = 0;
  int stall_episodes = 0;

  // antenna packets, by {tag, block}
  bit ant_in_packet = 0;
  logic [7:0] ant_key;
  int ant_last_cycle[256];

  // LLR blocks
  bit llr_open = 0;
  logic [8:0] llr_block;
  int llr_last_cycle;
  int latency_count = 0;
  int latency_max = 0;
  longint latency_sum = 0;
  int latency_max_tag = 0;
  int latency_max_blk = 0;

  task automatic restart();
    cycle = 0;
    idle_cycles = 0;
    ant_beats = 0;
    chn_beats = 0;
    llr_beats = 0;
    ant_stall = 0;
    ant_stall_running = 0;
    first_ant_cycle = -1;
    stall_start = -1;
    stall_chn_held = 0;
    stall_episodes = 0;
    ant_in_packet = 0;
    llr_open = 0;
    latency_count = 0;
    latency_max = -1;
    latency_sum = 0;
    for (int i = 0; i < 256; i++) ant_last_cycle[i] = -1;
  endtask

  initial restart();

  // Latency runs from a block's last antenna beat to its last LLR beat, which is
  // known once the next block starts or the case ends.
  task automatic close_block();
    int latency;
    if (!llr_open) return;
    llr_open = 0;
    if (llr_block[8] || ant_last_cycle[llr_block[7:0]] < 0) return;
    latency = llr_last_cycle - ant_last_cycle[llr_block[7:0]];
    ant_last_cycle[llr_block[7:0]] = -1;
    latency_count++;
    latency_sum += latency;
    $display("[meas] block tag %0d blk %0d latency %0d cycles", llr_block[7:4], llr_block[3:0],
             latency);
    if (latency_count == 1 || latency > latency_max) begin
      latency_max = latency;
      latency_max_tag = llr_block[7:4];
      latency_max_blk = llr_block[3:0];
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    idle_cycles++;

    // antenna stream
    if (ant_tvalid && !ant_tready && rst_n) begin
      ant_stall++;
      if (first_ant_cycle >= 0) begin
        ant_stall_running++;
        if (stall_start < 0) begin
          stall_start = cycle;
          stall_chn_held = 0;
        end
        if (chn_tvalid && !chn_tready) stall_chn_held++;
      end
    end else if (stall_start >= 0) begin
      stall_episodes++;
      if (stall_episodes <= StallEpisodesShown)
        $display(
            "[meas] antenna held back %0d cycles from cycle %0d in tag %0d blk %0d, channel held in %0d",
            cycle - stall_start,
            stall_start,
            (ant_in_packet ? ant_key : ant_tuser) >> 4,
            (ant_in_packet ? ant_key : ant_tuser) & 4'hF,
            stall_chn_held
        );
      stall_start = -1;
    end
    if (rst_n && ant_tvalid && ant_tready) begin
      idle_cycles = 0;
      ant_beats++;
      if (first_ant_cycle < 0) first_ant_cycle = cycle;
      if (!ant_in_packet) ant_key = ant_tuser;
      ant_in_packet = !ant_tlast;
      if (ant_tlast) ant_last_cycle[ant_key] = cycle;
    end

    // channel stream
    if (rst_n && chn_tvalid && chn_tready) begin
      idle_cycles = 0;
      chn_beats++;
    end

    // LLR stream
    if (rst_n && llr_tvalid && llr_tready) begin
      idle_cycles = 0;
      llr_beats++;
      if (llr_open && llr_tuser != llr_block) close_block();
      llr_open = 1;
      llr_block = llr_tuser;
      llr_last_cycle = cycle;
    end

    if (watchdog_armed && idle_cycles >= watchdog_limit && !watchdog_fired) begin
      watchdog_fired = 1;
      $error("[watchdog] no stream beat for %0d cycles at cycle %0d (ant %0d, chn %0d, llr %0d)",
             watchdog_limit, cycle, ant_beats, chn_beats, llr_beats);
    end
  end

  task automatic report(input string case_name);
    close_block();
    $display("[meas] case %s: total cycles %0d, beats ant %0d chn %0d llr %0d", case_name, cycle,
             ant_beats, chn_beats, llr_beats);
    $display("[meas] case %s: antenna backpressure %0d cycles, %0d after the first antenna beat",
             case_name, ant_stall, ant_stall_running);
    if (latency_count > 0)
      $display(
          "[meas] case %s: block latency over %0d blocks: mean %0d, max %0d (tag %0d blk %0d)",
          case_name,
          latency_count,
          latency_sum / latency_count,
          latency_max,
          latency_max_tag,
          latency_max_blk
      );
    else $display("[meas] case %s: no block latency measured", case_name);
  endtask

endmodule
