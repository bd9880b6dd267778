// Radio-unit frame source with skew, gaps, held frames and stalls
`timescale 1ns / 1ps

module bz_tbd_ru_src #(
    parameter integer UNIT = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata,
    output logic        tlast
);

  // beats of the case, and the first beat of each frame
  logic [63:0] beat_data       [$];
  logic        beat_last       [$];
  int          beat_frame      [$];
  int          frame_first     [$];

  // per-frame timing
  int          frame_delay     [$];
  int          stall_after     [$];
  int          stall_cycles    [$];
  int          gate_unit       [$];
  int          gate_frame      [$];
  int          gate_edge       [$];
  int          gate_cycles     [$];

  // Dribbled payload: a pause of dribble_cycles before every dribble_every-th
  // beat. With a tail gate the payload then spreads evenly up to its TLAST,
  // which waits until tail_cycles after the other unit's event.
  int          dribble_every   [$];
  int          dribble_cycles  [$];
  int          tail_unit       [$];
  int          tail_frame      [$];
  int          tail_edge       [$];
  int          tail_cycles     [$];

  // Pacing: earliest header cycle of a frame, counted from the start, and the
  // span its payload is spread over (0 sends it as a burst). -1 leaves the
  // frame unpaced.
  int          frame_release   [$];
  int          frame_spread    [$];

  // settings
  bit          enable = 0;
  int          skew = 0;
  int          jitter = 0;
  int          gap_pct = 0;
  int          rng = 1;
  bit          trace = 0;

  // progress
  int          index = 0;
  bit          planned = 0;
  int          hold_until = 0;
  int          frames_sent = 0;
  int          start_cycle = -1;
  int          pace_due = 0;
  int          pace_late_max = 0;
  int          pace_late_frames = 0;

  function automatic bit done();
    return index >= beat_data.size();
  endfunction

  function automatic bit mid_frame();
    return index > 0 && index < beat_data.size() && !beat_last[index-1];
  endfunction

  task automatic restart();
    enable = 0;
    index = 0;
    planned = 0;
    hold_until = 0;
    frames_sent = 0;
    start_cycle = -1;
    pace_late_max = 0;
    pace_late_frames = 0;
  endtask

  function automatic int frame_count();
    return frame_first.size();
  endfunction

  // One beat a line, "L DATA" in hex
  task automatic load(input string path);
    int fd;
    int count;
    logic last;
    logic [63:0] data;
    bit frame_open;
    beat_data.delete();
    beat_last.delete();
    beat_frame.delete();
    frame_first.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "[ru%0d] cannot open %s", UNIT, path);
    frame_open = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h\n", last, data);
      if (count <= 0) break;
      if (count != 2)
        $fatal(1, "[ru%0d] malformed line %0d in %s", UNIT, beat_data.size() + 1, path);
      if (!frame_open) begin
        frame_first.push_back(beat_data.size());
        frame_open = 1;
      end
      beat_frame.push_back(frame_first.size() - 1);
      beat_data.push_back(data);
      beat_last.push_back(last);
      if (last) frame_open = 0;
    end
    $fclose(fd);
    if (frame_open) $fatal(1, "[ru%0d] %s ends inside a frame", UNIT, path);

    frame_delay.delete();
    stall_after.delete();
    stall_cycles.delete();
    gate_unit.delete();
    gate_frame.delete();
    gate_edge.delete();
    gate_cycles.delete();
    frame_release.delete();
    frame_spread.delete();
    dribble_every.delete();
    dribble_cycles.delete();
    tail_unit.delete();
    tail_frame.delete();
    tail_edge.delete();
    tail_cycles.delete();
    for (int f = 0; f < frame_first.size(); f++) begin
      frame_delay.push_back(0);
      stall_after.push_back(-1);
      stall_cycles.push_back(0);
      gate_unit.push_back(-1);
      gate_frame.push_back(0);
      gate_edge.push_back(0);
      gate_cycles.push_back(0);
      frame_release.push_back(-1);
      frame_spread.push_back(0);
      dribble_every.push_back(0);
      dribble_cycles.push_back(0);
      tail_unit.push_back(-1);
      tail_frame.push_back(0);
      tail_edge.push_back(0);
      tail_cycles.push_back(0);
    end
  endtask

  task automatic configure(input int start_skew, input int frame_jitter, input int gap,
                           input int seed);
    skew = start_skew;
    jitter = frame_jitter;
    gap_pct = gap;
    rng = seed;
  endtask

  task automatic set_frame(input int frame, input int delay, input int after, input int cycles,
                           input int unit, input int other_frame, input int edge_kind,
                           input int guard);
    if (frame < 0 || frame >= frame_first.size())
      $fatal(1, "[ru%0d] timing names frame %0d of %0d", UNIT, frame, frame_first.size());
    frame_delay[frame] = delay;
    stall_after[frame] = after;
    stall_cycles[frame] = cycles;
    gate_unit[frame] = unit;
    gate_frame[frame] = other_frame;
    gate_edge[frame] = edge_kind;
    gate_cycles[frame] = guard;
  endtask

  task automatic set_dribble(input int frame, input int every, input int cycles, input int unit,
                             input int other_frame, input int edge_kind, input int guard);
    if (frame < 0 || frame >= frame_first.size())
      $fatal(1, "[ru%0d] dribble names frame %0d of %0d", UNIT, frame, frame_first.size());
    dribble_every[frame] = every;
    dribble_cycles[frame] = cycles;
    tail_unit[frame] = unit;
    tail_frame[frame] = other_frame;
    tail_edge[frame] = edge_kind;
    tail_cycles[frame] = guard;
  endtask

  // A released header waits until the given cycle after the start.
  task automatic set_release(input int frame, input int cycle);
    if (frame < 0 || frame >= frame_first.size())
      $fatal(1, "[ru%0d] release names frame %0d of %0d", UNIT, frame, frame_first.size());
    frame_release[frame] = cycle;
    frame_spread[frame]  = 0;
  endtask

  function automatic int frame_length(input int frame);
    if (frame + 1 < frame_first.size()) return frame_first[frame+1] - frame_first[frame];
    return beat_data.size() - frame_first[frame];
  endfunction

  // Releases every z frame one block period after the previous one, the
  // first at lead cycles after the start. The period of a frame comes from
  // the slot its tag names, in queue order. G frames stay unpaced, so each
  // goes out right after the frame before it. A negative lead releases the
  // first z frame when the frames ahead of it have had time to pass.
  task automatic pace(input int lead, input int slot_period[$], input bit spread_payload);
    int slot;
    int due;
    logic [63:0] head;
    if (slot_period.size() == 0) return;
    slot = 0;
    due  = lead;
    for (int f = 0; f < frame_first.size(); f++) begin
      head = beat_data[frame_first[f]];
      if (head[1:0] != 2'd1) continue;
      while (slot < slot_period.size() - 1 && slot % 16 != head[7:4]) slot++;
      if (due < 0) due = frame_first[f];
      frame_release[f] = due;
      frame_spread[f]  = spread_payload ? slot_period[slot] : 0;
      due += slot_period[slot];
    end
  endtask

  function automatic int draw(input int range);
    if (range <= 1) return 0;
    return $unsigned($random(rng)) % range;
  endfunction

  // Decides once, when a beat comes up, the cycle from which it may be
  // offered. A gated header waits until the other unit's event has happened.
  function automatic bit plan_beat(input int now);
    int frame;
    int offset;
    int start;
    int opened;
    int remaining;
    frame  = beat_frame[index];
    offset = index - frame_first[frame];
    if (offset == 0) begin
      start = now + (index == 0 ? skew : 0);
      if (gate_unit[frame] >= 0) begin
        if (!bz_tbd_pkg::seen(gate_unit[frame], gate_frame[frame], gate_edge[frame])) return 0;
        opened = bz_tbd_pkg::seen_at(gate_unit[frame], gate_frame[frame], gate_edge[frame]) +
            gate_cycles[frame];
        if (opened > start) start = opened;
      end
      if (frame_release[frame] >= 0) begin
        pace_due = start_cycle + frame_release[frame];
        if (pace_due > start) start = pace_due;
      end
      hold_until = start + frame_delay[frame] + draw(jitter + 1);
    end else if (offset == stall_after[frame] + 1) begin
      hold_until = now + stall_cycles[frame];
    end else if (dribble_every[frame] > 0) begin
      remaining = frame_length(frame) - offset;
      if (tail_unit[frame] >= 0 && bz_tbd_pkg::seen(
              tail_unit[frame], tail_frame[frame], tail_edge[frame]
          )) begin
        opened = bz_tbd_pkg::seen_at(tail_unit[frame], tail_frame[frame], tail_edge[frame]) +
            tail_cycles[frame];
        hold_until = now + (opened > now ? (opened - now) / remaining : 0);
      end else if (tail_unit[frame] >= 0 && remaining == 1) begin
        return 0;
      end else if (offset % dribble_every[frame] == 0) begin
        hold_until = now + dribble_cycles[frame];
      end else begin
        hold_until = now;
      end
    end else if (frame_spread[frame] > 0) begin
      hold_until = pace_due + (offset * frame_spread[frame]) / frame_length(frame);
      if (hold_until < now) hold_until = now;
    end else if (gap_pct > 0 && draw(100) < gap_pct) begin
      hold_until = now + 1 + draw(3);
    end else begin
      hold_until = now;
    end
    return 1;
  endfunction

  task automatic present();
    tvalid <= 1'b1;
    tdata  <= beat_data[index];
    tlast  <= beat_last[index];
  endtask

  task automatic idle();
    tvalid <= 1'b0;
    tdata  <= 'x;
    tlast  <= 1'bx;
  endtask

  initial idle();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle();
      planned = 0;
    end else begin
      if (tvalid && tready) begin
        if (index == frame_first[beat_frame[index]]) begin
          bz_tbd_pkg::note(UNIT, beat_frame[index], 0, bz_tbd_pkg::cycle);
          // A header offered at its release is accepted one edge later at the earliest.
          if (frame_release[beat_frame[index]] >= 0 && bz_tbd_pkg::cycle > pace_due + 1) begin
            pace_late_frames++;
            if (bz_tbd_pkg::cycle - pace_due - 1 > pace_late_max)
              pace_late_max = bz_tbd_pkg::cycle - pace_due - 1;
          end
          if (trace)
            $display(
                "[ru%0d] cycle %0d: frame %0d header %016h",
                UNIT,
                bz_tbd_pkg::cycle,
                beat_frame[index],
                beat_data[index]
            );
        end
        if (beat_last[index]) begin
          bz_tbd_pkg::note(UNIT, beat_frame[index], 1, bz_tbd_pkg::cycle);
          frames_sent++;
        end
        index++;
        planned = 0;
      end

      if (tvalid && !tready) begin
        // hold the beat
      end else if (enable && !done()) begin
        if (start_cycle < 0) start_cycle = bz_tbd_pkg::cycle;
        if (!planned) planned = plan_beat(bz_tbd_pkg::cycle);
        if (planned && bz_tbd_pkg::cycle >= hold_until) present();
        else idle();
      end else begin
        idle();
      end
    end
  end

endmodule
